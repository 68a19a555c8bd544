#!/usr/bin/env bash
# Mutant draw and run
#   scripts/mutants.sh draw N UNIT...   append N rows drawn from rtl/ol_<unit>.sv
#   scripts/mutants.sh run              run every row that names a test target, and prove every
#                                       equivalent row again
#   scripts/mutants.sh prove ID         prove row ID equivalent with eqy, SymbiYosys or Yosys
# MUTANT_JOBS rows, proofs and baseline targets run at a time (JOBS, else the number of cores, by
# default). A row is stopped after MUTANT_TIMEOUT s and a proof after MUTANT_PROOF_TIMEOUT s.
# MUTANT_ROWS, a list of row IDs, limits run to those rows. A row's test is a make target, which may
# be followed by variable settings such as TOP_SMOKE_CASES=... that narrow it.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
work=$root/build/mutants
filelist=${FILELIST:-rtl/ol_bpu.f}
timeout_seconds=${MUTANT_TIMEOUT:-1200}
proof_timeout_seconds=${MUTANT_PROOF_TIMEOUT:-2400}
parallel=${MUTANT_JOBS:-${JOBS:-$(nproc)}}
[[ $parallel -ge 1 ]] || parallel=1

# Proofs that take minutes, started first and longest first
long_proofs="m018 m017 m062 m044 m020 m043"
mkdir -p "$work"

# Share one compiler cache between the work tree and every copy
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}

# Build the top-level harness without optimization, as a row runs only a few short cases on it
export SIM_CXX_OPT=-O0

# Print file, line, old text and new text for every logic line with an applicable operator.
# Comments, blank lines, declarations, loop headers, generate conditions and the assertion section
# of each module are skipped.
candidates() {
  perl -e '
    my @operators = (
      [qr/ == /, " != "], [qr/ != /, " == "], [qr/ && /, " || "], [qr/ \|\| /, " && "],
      [qr/ < /, " <= "], [qr/ <= /, " < "], [qr/ > /, " >= "], [qr/ >= /, " > "],
      [qr/ \+ 1(?![\w\x27])/, " + 2"], [qr/~(?=[\w(\{])/, ""],
      [qr/1\x27b1/, "1\x27b0"], [qr/1\x27b0/, "1\x27b1"], [qr/ & /, " | "], [qr/ \| /, " & "]);
    my $declaration = qr/^(input|output|inout|logic|wire|reg|bit|int|integer|genvar|parameter|
      localparam|typedef|import|module|endmodule|package|endpackage|function|endfunction|task|
      endtask|`)\b/x;
    for my $file (@ARGV) {
      open(my $handle, "<", $file) or die "mutants: cannot read $file\n";
      my ($in_comment, $in_assertions) = (0, 0);
      while (my $line = <$handle>) {
        chomp $line;
        my $text = $line =~ s/^\s+|\s+$//gr;
        $in_assertions = 0 if $text =~ /^endmodule\b/;
        $in_assertions = 1 if $text =~ /^(\w+\s*:\s*)?(assert|assume|cover)\b|^\w+_[AM]\s*:$|^`ifndef SYNTHESIS/;
        $in_comment = 1 if $text =~ m{^/\*};
        my $skip = $in_comment || $in_assertions || $text eq "" || $text =~ m{^//} ||
          $text =~ $declaration || $text =~ /^for\b|\bbegin\s*:\s*gen_|\t|\$(error|fatal|warning|info|display)/;
        $in_comment = 0 if $text =~ m{\*/};
        next if $skip;
        my $code = $text =~ s{\s*//.*$}{}r;
        # Skip the nonblocking assignment itself so that only a comparison <= is changed.
        my $start = $code =~ /^[\w.\[\]:\x27+\-{}, ]+? <= / ? $+[0] : 0;
        my $new;
        for my $operator (@operators) {
          my ($pattern, $replacement) = @$operator;
          my $tail = substr($code, $start);
          if ($tail =~ $pattern) {
            $new = substr($code, 0, $start + $-[0]) . $replacement . substr($tail, $+[0]);
            last;
          }
        }
        if (!defined $new && $code =~ / \? ([^?:;()]+) : ([^?:;()]+);$/) {
          $new = substr($code, 0, $-[0]) . " ? $2 : $1;";
        }
        $new .= substr($text, length($code)) if defined $new;
        print join("\t", $file, $., $text, $new), "\n" if defined $new && $new ne $text;
      }
    }' "$@"
}

# Apply one row to a copy: the line with the old text nearest the line number, where runs of
# spaces compare equal because formatting realigns statements
apply() {
  perl -e '
    my ($line, $old, $new, $file) = @ARGV;
    open(my $input, "<", $file) or die "cannot read $file\n";
    my @lines = <$input>;
    my $plain = sub { my $text = shift; $text =~ s/^\s+|\s+$//g; $text =~ s/\s+/ /g; $text };
    my @matches = sort { abs($a + 1 - $line) <=> abs($b + 1 - $line) }
      grep { $plain->($lines[$_]) eq $plain->($old) } 0 .. $#lines;
    die "line gone\n" unless @matches;
    my $index = $matches[0];
    $lines[$index] =~ s/^(\s*).*$/$1$new/;
    open(my $output, ">", $file) or die "cannot write $file\n";
    print $output @lines;' "$@"
}

# Copy a work tree without build outputs: copy_tree FROM TO
copy_tree() {
  rm -rf "$2"
  mkdir -p "$2"
  tar -C "$1" --exclude=./build --exclude=./.git -cf - . | tar -C "$2" -xf -
}

# Wait until fewer than parallel jobs run
throttle() {
  while [[ $(jobs -rp | wc -l) -ge $parallel ]]; do
    wait -n || true
  done
}

# Set took to the wall time since START and the CPU time of the finished child processes
# (elapsed START). times runs in this shell, because a subshell counts only its own children.
elapsed() {
  local file=$work/times.$BASHPID cpu
  times > "$file"
  cpu=$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($i, t, /[ms]/); s += t[1] * 60 + t[2] } }
    END { printf "%d", s }' "$file")
  rm -f "$file"
  took="$((SECONDS - $1)) s, $cpu s CPU"
}

# Check that a module still builds with the simulation warning set: builds TREE MODULE [FLAG...]
builds() {
  local tree=$1 module=$2
  shift 2
  (cd "$tree" && verilator --lint-only "$@" rtl/lint/waivers.vlt -f "$filelist" --top-module "$module")
}

# Lint warnings stay warnings in a mutated copy, both in its build check and in its test builds.
# A fault such as a wider constant trips a width rule, which make lint enforces on the design but
# which does not stop the copy from building and running its test.
copy_lint=-Wno-fatal

draw() {
  local count=$1
  shift
  local files=() unit
  for unit in "$@"; do
    [[ -f $root/rtl/ol_$unit.sv ]] || { echo "mutants: rtl/ol_$unit.sv is missing" >&2; exit 1; }
    files+=("rtl/ol_$unit.sv")
  done

  # Make the fixed random source
  head -c 1M < <(yes olifants) > "$work/random-source"

  # Leave out lines already in the table
  local last available
  last=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
  (cd "$root" && candidates "${files[@]}") |
    awk -F'\t' 'NR == FNR { if ($1 ~ /^m[0-9]+$/) seen[$2 "\t" $4] = 1; next } !(($1 "\t" $3) in seen)' "$table" - \
      > "$work/candidates.tsv"
  available=$(wc -l < "$work/candidates.tsv")
  if [[ $available -lt $count ]]; then
    echo "mutants: only $available new candidate lines for $count rows, nothing drawn" >&2
    exit 1
  fi

  # Draw and append
  shuf -n "$count" --random-source="$work/random-source" "$work/candidates.tsv" |
    awk -F'\t' -v last="$last" '{ printf "m%03d\t%s\t%s\t%s\t%s\t-\tnew\n", last + NR, $1, $2, $3, $4 }' \
      > "$work/drawn.tsv"
  cat "$work/drawn.tsv" >> "$table"
  cat "$work/drawn.tsv"
  echo "mutants: drew $count rows from $available candidate lines"
}

# Prove one row equivalent with its configuration dv/mutants/eqy/ID.eqy, ID.sby for a proof
# from reset with SymbiYosys, or ID.ys for a Yosys equivalence script, which read the file lists
# gold.f of the unmutated copy and gate.f of the mutated copy: prove ID [SOURCE TREE]. A proof that
# assumes something of the rest of the design has ID.env.ys, which proves that on the unmutated copy.
prove() {
  local id=$1 source=${2:-$root} dir=$work/$1-eqy tool=eqy config=$root/dv/mutants/eqy/$1.eqy
  local row file line old new
  if [[ -f $root/dv/mutants/eqy/$1.sby ]]; then
    tool=sby
    config=$root/dv/mutants/eqy/$1.sby
  elif [[ -f $root/dv/mutants/eqy/$1.ys ]]; then
    tool=yosys
    config=$root/dv/mutants/eqy/$1.ys
  fi
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [[ -n $row ]] || { echo "mutants: no row $id" >&2; exit 1; }
  [[ -f $config ]] || { echo "mutants: $config is missing" >&2; exit 1; }
  IFS=$'\t' read -r _ file line old new _ <<< "$row"
  echo "mutants: proving $id equivalent with $tool, work folder $dir"
  copy_tree "$source" "$dir/gold"
  copy_tree "$source" "$dir/gate"
  apply "$line" "$old" "$new" "$dir/gate/$file"
  # Read the clock gate model of the proofs, because a proof runs on one clock and cannot take a
  # clock derived through the gate's latch. Equivalence on the free clock implies it on any gating.
  local side
  for side in gold gate; do
    sed "s|^rtl/ol_clock_gate.sv\$|dv/formal/ol_clock_gate.sv|; s|^|$side/|" "$dir/$side/$filelist" \
      > "$dir/$side.f"
  done

  # Prove first what the proof assumes of the rest of the design, with ID.env.ys on gold.f
  if [[ -f $root/dv/mutants/eqy/$id.env.ys ]]; then
    (cd "$dir" && TMPDIR=/tmp TERM=xterm yosys -q -l environment.log "$root/dv/mutants/eqy/$id.env.ys")
    echo "mutants: $id assumption proved on the unmutated design, log in $dir/environment.log"
  fi

  if [[ $tool == yosys ]]; then
    (cd "$dir" && TMPDIR=/tmp TERM=xterm yosys -q -l proof.log "$config")
    echo "mutants: $id proved equivalent, log in $dir/proof.log"
  else
    (cd "$dir" && TMPDIR=/tmp TERM=xterm "$tool" -f -j2 -d proof "$config")
  fi
}

# Apply one row to its own copy of the baseline, run its test and record the result in the table
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 target=$6 status=$7 copy=$work/$1 log=$work/$1.log result
  local start=$SECONDS
  copy_tree "$work/baseline" "$copy"
  if ! apply "$line" "$old" "$new" "$copy/$file" 2> "$log"; then
    result=line-gone
  elif ! builds "$copy" "$(basename "$file" .sv)" "$copy_lint" >> "$log" 2>&1; then
    result=no-build
  elif timeout "$timeout_seconds" make -C "$copy" JOBS=2 VERILATOR="verilator $copy_lint" $target \
    < /dev/null >> "$log" 2>&1; then
    result=survived
  elif [[ $? -eq 124 ]]; then
    result=timeout
  elif grep -qE '^%Error: Exiting due to|:[0-9]+:[0-9]+: (fatal )?error: |collect2: error' "$log"; then
    result=no-build
  else
    result=killed
  fi
  echo "$result" > "$work/$id.result"

  # Keep a waiver, an open survivor's reason or an equivalence proof, else write the result
  elapsed "$start"
  if [[ $status == waived* || $status == equivalent* || ($status == open* && $result == survived) ]]; then
    echo "mutants: $id $file:$line $target $result, ${status%%:*}, $took"
  else
    echo "mutants: $id $file:$line $target $result, $took"
    status=$result
  fi
  (
    flock 9
    awk -F'\t' -v OFS='\t' -v id="$id" -v status="$status" '$1 == id { $7 = status } 1' "$table" \
      > "$work/table.tsv"
    cp "$work/table.tsv" "$table"
  ) 9> "$work/table.lock"
  rm -rf "$copy"
}

# Prove one equivalent row again on the baseline and record proved, failed or timeout
prove_row() {
  local id=$1 log=$work/$1-proof.log result start=$SECONDS
  if timeout "$proof_timeout_seconds" "$root/scripts/mutants.sh" prove "$id" "$work/baseline" < /dev/null > "$log" 2>&1; then
    result=proved
  elif [[ $? -eq 124 ]]; then
    result=timeout
  else
    result=failed
  fi
  echo "$result" > "$work/$id.proof"
  elapsed "$start"
  echo "mutants: $id proof $result in $took, log in $log"
}

# Run the tests of one target without a mutant, one after another in its own copy so that they
# share one build, whose folder sits where a row has its own and hits the same cache entries
run_baseline() {
  local target=$1 rows=$2 copy=$work/baseline-$1 test start=$SECONDS
  copy_tree "$work/baseline" "$copy"
  while read -r test; do
    timeout "$timeout_seconds" make -C "$copy" JOBS=2 $test < /dev/null >> "$work/baseline-$target.log" 2>&1 ||
      echo "$test" >> "$work/baseline-failed"
  done < <(cut -f6 <<< "$rows" | sort -u | awk -v target="$target" '$1 == target')
  rm -rf "$copy"
  elapsed "$start"
  echo "mutants: baseline $target in $took"
}

run() {
  local rows
  rows=$(awk -F'\t' -v ids=" ${MUTANT_ROWS:-} " \
    '$1 ~ /^m[0-9]+$/ && $6 != "-" && $6 != "" && (ids ~ /^ *$/ || index(ids, " " $1 " "))' "$table")
  [[ -n $rows ]] || { echo "mutants: no row names a test target" >&2; exit 1; }

  # Check that every module with a row builds without its fault
  local baseline=$work/baseline target module
  copy_tree "$root" "$baseline"
  rm -f "$work/baseline-failed" "$work"/baseline-*.log "$work"/m*.result "$work"/m*.proof
  local modules
  modules=$(cut -f2 <<< "$rows" | sort -u | xargs -n1 basename | sed 's/\.sv$//')
  for module in $modules; do
    builds "$baseline" "$module" > "$work/baseline-$module.log" 2>&1 ||
      { echo "mutants: $module does not build without a mutant, see $work/baseline-$module.log" >&2; exit 1; } &
  done
  for module in $modules; do
    wait -n || exit 1
  done

  # Order the pool: the baseline of the top-level targets, the proofs that take minutes, the
  # baseline of the unit targets, the rows on the top-level harness, the unit rows and the other
  # proofs. Rows do not wait for the baseline, whose failure fails the run at the end.
  local id file line old new status
  {
    cut -f6 <<< "$rows" | cut -d' ' -f1 | sort -u | awk '!/^test-unit-/ { print "baseline\t" $0 }'
    for id in $long_proofs; do
      awk -F'\t' -v id="$id" '$1 == id && $7 ~ /^equivalent/ { print "prove\t" $0 }' <<< "$rows"
    done
    cut -f6 <<< "$rows" | cut -d' ' -f1 | sort -u | awk '/^test-unit-/ { print "baseline\t" $0 }'
    awk -F'\t' '$6 !~ /^test-unit-/ { print "test\t" $0 }' <<< "$rows"
    awk -F'\t' '$6 ~ /^test-unit-/ { print "test\t" $0 }' <<< "$rows"
    awk -F'\t' -v long=" $long_proofs " \
      '$7 ~ /^equivalent/ && !index(long, " " $1 " ") { print "prove\t" $0 }' <<< "$rows"
  } > "$work/order.tsv"
  echo "mutants: $(wc -l <<< "$rows") rows, their baseline and proofs, $parallel jobs at a time"

  local kind
  while IFS=$'\t' read -r kind id file line old new target status; do
    throttle
    case $kind in
      baseline) run_baseline "$id" "$rows" & ;;
      prove) prove_row "$id" & ;;
      *) run_row "$id" "$file" "$line" "$old" "$new" "$target" "$status" & ;;
    esac
  done < "$work/order.tsv"
  wait

  # Count the rows. An equivalent row counts only when its test passes on it and its proof passes
  # in this run. A waived or open row must survive, or is counted killed. Every other result fails.
  local result proof failed=0 killed=0 equivalent=0 waived=0 open=0 total=0
  while IFS=$'\t' read -r id file line old new target status; do
    total=$((total + 1))
    result=$(cat "$work/$id.result" 2> /dev/null || echo missing)
    proof=$(cat "$work/$id.proof" 2> /dev/null || echo missing)
    if [[ $status == equivalent* ]]; then
      if [[ $result == survived && $proof == proved ]]; then
        equivalent=$((equivalent + 1))
      else
        failed=$((failed + 1))
        echo "mutants: $id is marked equivalent, but its test gave $result and its proof $proof"
      fi
    elif [[ $result == killed ]]; then
      killed=$((killed + 1))
      [[ $status == waived* || $status == open* ]] &&
        echo "mutants: $id is killed, so its ${status%%:*} status can go"
    elif [[ $result == survived && $status == waived* ]]; then
      waived=$((waived + 1))
    elif [[ $result == survived && $status == open* ]]; then
      open=$((open + 1))
      echo "mutants: $id survives with no test or proof yet, a known issue"
    else
      failed=$((failed + 1))
      echo "mutants: $id gave $result and is neither killed nor a waived, equivalent or open survivor"
    fi
  done <<< "$rows"

  # Hold the waivers to the two that the whole table may carry
  local waivers
  waivers=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ && $7 ~ /^waived/' "$table" | wc -l)
  if [[ $waivers -gt 2 ]]; then
    echo "mutants: the table waives $waivers rows, more than the two allowed"
    failed=$((failed + 1))
  fi
  # Fail the run when a row's test fails without the mutant too
  local baseline_failed=0
  if [[ -f $work/baseline-failed ]]; then
    while read -r test; do
      echo "mutants: $test fails without a mutant, see $work/baseline-${test%% *}.log"
      baseline_failed=$((baseline_failed + 1))
    done < "$work/baseline-failed"
  fi
  echo "mutants: $total rows: $killed killed, $equivalent equivalent (proved in this run)," \
    "$waived waived, $open open, $failed failed"
  [[ $failed -eq 0 && $baseline_failed -eq 0 ]]
}

case ${1:-} in
  draw) [[ $# -ge 3 ]] || { echo "usage: $0 draw N UNIT..." >&2; exit 2; }; shift; draw "$@" ;;
  run) run ;;
  prove) [[ $# -eq 2 || $# -eq 3 ]] || { echo "usage: $0 prove ID" >&2; exit 2; }; shift; prove "$@" ;;
  *) echo "usage: $0 draw N UNIT... | run | prove ID" >&2; exit 2 ;;
esac
