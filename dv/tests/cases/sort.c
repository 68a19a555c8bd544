/* Sorting */

#include "prog.h"

#define INSERTION_SIZE PICK(96, 48)
#define QUICK_SIZE PICK(512, 96)
#define BUBBLE_SIZE PICK(64, 32)

static int32_t data[512];

static NOINLINE void insertion_sort(int32_t *array, int size)
{
  for (int i = 1; i < size; i++) {
    int32_t value = array[i];
    int j = i - 1;
    while (j >= 0 && array[j] > value) {
      array[j + 1] = array[j];
      j--;
    }
    array[j + 1] = value;
  }
}

static NOINLINE void quick_sort(int32_t *array, int low, int high)
{
  if (low >= high)
    return;

  /* Partition around the middle element */
  int32_t pivot = array[(low + high) / 2];
  int i = low;
  int j = high;
  while (i <= j) {
    while (array[i] < pivot)
      i++;
    while (array[j] > pivot)
      j--;
    if (i <= j) {
      int32_t swap = array[i];
      array[i] = array[j];
      array[j] = swap;
      i++;
      j--;
    }
  }
  quick_sort(array, low, j);
  quick_sort(array, i, high);
}

static NOINLINE void bubble_sort(int32_t *array, int size)
{
  int swapped = 1;
  for (int pass = 0; swapped && pass < size - 1; pass++) {
    swapped = 0;
    for (int i = 0; i < size - 1 - pass; i++) {
      if (array[i] > array[i + 1]) {
        int32_t swap = array[i];
        array[i] = array[i + 1];
        array[i + 1] = swap;
        swapped = 1;
      }
    }
  }
}

/* Fill the array and return a checksum of its contents */
static uint64_t fill(int size, uint32_t *seed, uint32_t mask)
{
  uint64_t checksum = 0;
  for (int i = 0; i < size; i++) {
    data[i] = (int32_t)(next_random(seed) & mask) - (int32_t)(mask / 2);
    checksum += (uint64_t)((int64_t)data[i] * data[i]) + (uint32_t)data[i];
  }
  return checksum;
}

/* Count order faults and checksum differences */
static int check(int size, uint64_t checksum)
{
  int errors = 0;
  for (int i = 0; i < size; i++) {
    if (i != 0 && data[i - 1] > data[i])
      errors++;
    checksum -= (uint64_t)((int64_t)data[i] * data[i]) + (uint32_t)data[i];
  }
  return errors + (checksum != 0);
}

int main(void)
{
  uint32_t seed = 0x1234567u;
  int errors = 0;

  for (int rep = 0; rep < PICK(3, 1); rep++) {
    uint64_t checksum = fill(INSERTION_SIZE, &seed, 0xffff);
    insertion_sort(data, INSERTION_SIZE);
    errors += check(INSERTION_SIZE, checksum);

    checksum = fill(QUICK_SIZE, &seed, 0x3ff);
    quick_sort(data, 0, QUICK_SIZE - 1);
    errors += check(QUICK_SIZE, checksum);

    checksum = fill(BUBBLE_SIZE, &seed, 0xff);
    bubble_sort(data, BUBBLE_SIZE);
    errors += check(BUBBLE_SIZE, checksum);
  }

  return errors != 0;
}
