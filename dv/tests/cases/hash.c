/* Open-addressing hash table */

#include "prog.h"

#define TABLE_BITS PICK(10, 7)
#define TABLE_SIZE (1 << TABLE_BITS)
#define KEY_COUNT (TABLE_SIZE * 3 / 4)
#define EMPTY 0u

static uint32_t table_key[1 << 10];
static int32_t table_value[1 << 10];
static uint32_t inserted[1 << 10];

static inline uint32_t slot_of(uint32_t key)
{
  return (key * 2654435761u) >> (32 - TABLE_BITS);
}

/* Insert or update a key and return 1 when it was new */
static NOINLINE int insert(uint32_t key, int32_t value)
{
  uint32_t slot = slot_of(key);
  while (table_key[slot] != EMPTY) {
    if (table_key[slot] == key) {
      table_value[slot] = value;
      return 0;
    }
    slot = (slot + 1) & (TABLE_SIZE - 1);
  }
  table_key[slot] = key;
  table_value[slot] = value;
  return 1;
}

/* Return the value stored for key, or -1 */
static NOINLINE int32_t probe(uint32_t key)
{
  uint32_t slot = slot_of(key);
  while (table_key[slot] != EMPTY) {
    if (table_key[slot] == key)
      return table_value[slot];
    slot = (slot + 1) & (TABLE_SIZE - 1);
  }
  return -1;
}

/* Fill the table with odd keys, some repeated, and probe it */
static int run(uint32_t *seed, uint32_t key_mask)
{
  int errors = 0;
  int distinct = 0;

  for (int slot = 0; slot < TABLE_SIZE; slot++)
    table_key[slot] = EMPTY;

  /* Insert, counting new keys */
  for (int i = 0; i < KEY_COUNT; i++) {
    inserted[i] = (next_random(seed) & key_mask) | 1;
    distinct += insert(inserted[i], i);
  }

  /* Count the occupied slots independently */
  int occupied = 0;
  for (int slot = 0; slot < TABLE_SIZE; slot++)
    occupied += table_key[slot] != EMPTY;
  if (occupied != distinct)
    errors++;

  /* Find every key with the value of its latest insertion */
  for (int i = 0; i < KEY_COUNT; i++) {
    int32_t value = probe(inserted[i]);
    if (value < i || value >= KEY_COUNT || inserted[value] != inserted[i])
      errors++;
  }

  /* Miss every even key */
  for (int i = 0; i < KEY_COUNT; i++) {
    if (probe(next_random(seed) & ~1u) != -1)
      errors++;
  }
  return errors;
}

int main(void)
{
  uint32_t seed = 0xdeadbeefu;
  int errors = 0;

  for (int rep = 0; rep < PICK(2, 1); rep++)
    errors += run(&seed, rep == 0 ? 0xfffu : 0xffffffffu);

  return errors != 0;
}
