#!/usr/bin/env bash
# Mutation run: deliberate one-line RTL faults, each applied to a copy of rtl/ and tb/ and run against its tests.
#   tests/mutants.sh candidates [block]  candidate statement lines, classed control or data, of the monitor's
#                                        rtl/km_*.sv (no block, or match) or a companion's rtl/<block>/*.sv
#   tests/mutants.sh run <build> <jobs> <mutant list> [id...]
# run: the unmodified benches are <build>/<bench>/Vtb_<bench> (the Makefile's); mutant copies go to
# <build>/<list name>/<id> (<build>/mutants/<id> for tests/cases/mutants.tsv), built with $VERILATOR $VFLAGS
# (the Makefile's bench flags).
set -u
export LC_ALL=C
cmd=${1:-}

# A candidate is a statement line (assignment, if, else-if, case, return) outside comments, module headers,
# typedef bodies, instance connections, generate blocks' own lines, lint sinks (unused_*) and `ifndef SYNTHESIS
# blocks. Control: it holds a condition, or it assigns a state, handshake, pointer, counter, enable or flag
# signal: the last word of its name (without _r, _nxt, o_, _a, _b) is a control word, or some word is and the
# last is not a data word. Data: the rest.
if [ "$cmd" = candidates ]; then
  ctl_words="state valid bvalid rvalid ready awready wready arready bresp rresp tvalid tlast ptr occ count occupied
    unread held pending seen started lost lose latched trigger triggered capturing armed arm disarm run start done
    busy beat slot stored fetch grant req avail enable enabled ok commit fire handshake in en ce we write pop push
    nonempty accept timeout violation viol event events irq last full limit below above beyond edge step mapped
    legal prev locked causes pair follow sent strobe flag zero is out counters ordered"
  data_words="data stamp delta skew mask value record rdata wdata diff cause cycles index addr word merged period
    reason lane"
  # A block's units: not its package, nor its top level kestrel_<block>.sv, which only wires the units.
  block=${2:-match}
  case $block in
    match) files=$(ls rtl/km_*.sv | grep -v km_pkg.sv) ;;
    *) files=$(ls rtl/"$block"/*.sv | grep -vE "/(${block}_pkg|kestrel_${block})\.sv$") ;;
  esac
  [ -n "$files" ] || { echo "mutants: no RTL files for block '$block'" >&2; exit 1; }
  for f in $files; do
    awk -v file="$f" -v c="$ctl_words" -v d="$data_words" '
      BEGIN { split(c, w, " "); for (k in w) C[w[k]] = 1; split(d, w, " "); for (k in w) D[w[k]] = 1 }
      { line = $0; sub(/\/\/.*/, "", line) }
      line ~ /^`ifndef SYNTHESIS/ { skip = 1 } skip { if (line ~ /^`endif/) skip = 0; next }
      line ~ /^module / { header = 1 } header { if (line ~ /^ *\);/) header = 0; next }
      line ~ /typedef (enum|struct)/ { type = 1 } type { if (line ~ /}/) type = 0; next }
      line ~ /^ *(\.|\$error|for |localparam|parameter|logic|input|output|function|typedef|genvar|int )/ { next }
      line ~ /begin *: *g_/ || line ~ /^ *assign unused/ { next }
      {
        cond = (line ~ /(^|[^a-z_])(if|case) *\(/)
        stmt = cond || (line ~ /(^| )(assign|return) / || line ~ /[^=!<>]=[^=]|<=|\|=/)
        if (!stmt) next
        lhs = line; sub(/(<=|\|=|[^=!<>]=[^=]).*/, "", lhs); sub(/^ *(assign|else) +/, "", lhs)
        sub(/^ +/, "", lhs); sub(/[^a-z0-9_.].*/, "", lhs); gsub(/\./, "_", lhs)
        n = split(lhs, part, "_"); last = ""; any = 0
        for (k = 1; k <= n; k++) if (part[k] !~ /^(r|nxt|o|a|b)$/) { last = part[k]; any = any || (last in C) }
        ctl = cond || (last in C) || (any && !(last in D))
        t = line; sub(/^ +/, "", t); sub(/ +$/, "", t)
        printf "%s\t%s\t%d\t%s\n", (ctl ? "control" : "data"), file, FNR, t
      }' "$f"
  done | sort -t$'\t' -k1,1 -k2,2 -k3,3n
  exit 0
fi

[ "$cmd" = run ] || { echo "usage: $0 candidates | run <build> <jobs> <mutant list> [id...]" >&2; exit 2; }
# The run is one brace group, read whole before it starts, so an edit of this file cannot change a run under way.
{
build=$(cd "$2" && pwd) jobs=$3 list=$4
[ -f "$list" ] || { echo "mutants: no mutant list $list"; exit 1; }
shift 4
: "${VERILATOR:=verilator}" "${VFLAGS:?VFLAGS (the bench build flags) must be set}" "${MUT_TIMEOUT:=600}"
out=$build/$(basename "$list" .tsv)
export VERILATOR VFLAGS MUT_TIMEOUT build out
mkdir -p "$out"
# Test lines by name, from every test list (the known-issues list excepted).
grep -hvE '^\s*(#|$)' $(ls tests/cases/*.txt | grep -v known_issues.txt) > "$out/testlines"
grep -vE '^\s*(#|$)' "$list" > "$out/list"
# The full list is the 30 drawn lines; a run of selected ids checks only those.
rows=$(wc -l < "$out/list") selected=$#
[ "$selected" -gt 0 ] || [ "$rows" -eq 30 ] || echo "mutants: $list has $rows mutants, not 30"
if [ $# -gt 0 ]; then
  awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")' "$out/list" > "$out/list.sel" && mv "$out/list.sel" "$out/list"
  [ "$(wc -l < "$out/list")" -eq $# ] || { echo "mutants: not every id of '$*' is in $list" >&2; exit 1; }
fi

# Runs the test lines $3... on bench binary $2 the way tests/run_tests.sh does; logs in directory $1.
# Prints "killed <test>: <first error line>", "timeout <tests>" or "passed <tests>".
run_tests() {
  local dir=$1 bin=$2 name tl seed arg rc report first timed_out= passed=
  shift 2
  for name in "$@"; do
    tl=$(awk -v n="$name" '$2 == n' "$out/testlines")
    read -r -a args <<< "$tl"
    [ "${args[0]:-}" = "$bench" ] || { echo "error: no test line $name on bench $bench"; return; }
    seed=1
    for arg in "${args[@]:2}"; do case $arg in +seed=*) seed=${arg#+seed=} ;; esac; done
    timeout "$MUT_TIMEOUT" "$bin" +verilator+rand+reset+2 +verilator+seed+"$seed" "${args[@]:2}" > "$dir/$name.log" 2>&1
    rc=$?
    # A kill needs the bench's own report (a check, an RTL assertion or the cycle watchdog); a run that ends
    # without a verdict or a report (a crash) is an error, not a kill.
    report=$(grep -m1 -E '^TEST FAILED|Assertion failed|%Error|%Fatal|watchdog' "$dir/$name.log" | cut -c1-160)
    if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$dir/$name.log" && [ -z "$report" ]; then
      passed="$passed $name"
    elif [ $rc -eq 124 ]; then
      timed_out="$timed_out $name"
    elif [ -n "$report" ]; then
      # the first line of the report that names the failing check, else its first line
      first=$(grep -m1 -E '^(ERROR|MISMATCH)|Assertion failed|%Error|watchdog' "$dir/$name.log" | cut -c1-160)
      echo "killed $name: ${first:-$report}"
      return
    else
      echo "error: $name ended (exit $rc) without a verdict or a failure report"
      return
    fi
  done
  if [ -n "$timed_out" ]; then echo "timeout$timed_out"; else echo "passed$passed"; fi
}

# One job: a mutant, or base:<bench> (the unmodified bench, which must pass every test the list names for it).
run_one() {
  local id=$1 file line old new bench tests content res dir=$out/${1/:/_}
  rm -rf "$dir" && mkdir -p "$dir"
  if [[ $id == base:* ]]; then
    bench=${id#base:}
    tests=$(awk -F'\t' -v b="$bench" '$6 == b { print $7 }' "$out/list" | tr ',' '\n' | sort -u)
    res=$(run_tests "$dir" "$build/$bench/Vtb_$bench" $tests)
    case $res in passed*) echo "$id $res" ;; *) echo "$id error: on the unmodified RTL: $res" ;; esac
    return
  fi
  IFS=$'\t' read -r _ file line old new bench tests _ < <(awk -F'\t' -v id="$id" '$1 == id' "$out/list")
  cp -r rtl tb "$dir"/ || { echo "$id error: copy failed"; return; }
  content=$(sed -n "${line}p" "$file")
  if [[ $content != *"$old"* ]] || [[ ${content/"$old"/} == *"$old"* ]]; then
    echo "$id error: STALE TABLE: $file:$line does not hold the old text once: '$content'"; return
  fi
  NEWLINE=${content/"$old"/"$new"} awk -v n="$line" 'NR == n { $0 = ENVIRON["NEWLINE"] } { print }' "$file" \
    > "$dir/$file"
  [ "$(diff "$file" "$dir/$file" | grep -c '^[<>]')" = 2 ] || { echo "$id error: not a one-line change"; return; }
  if [ "$bench" = eqy ]; then
    # The equivalence check reads the unmodified RTL from gold/rtl/ and the mutated copy from rtl/.
    mkdir -p "$dir/gold" "$dir/tests" && cp -r rtl "$dir/gold/" && cp -r tests/equiv "$dir/tests/"
    if (cd "$dir" && timeout "$MUT_TIMEOUT" eqy -j 2 -f -d eqy "$tests" > eqy.log 2>&1) &&
      grep -q 'DONE (PASS, rc=0)' "$dir/eqy.log"; then
      echo "$id equivalent: $tests"
    else
      echo "$id error: eqy did not prove $tests ($dir/eqy.log)"
    fi
    return
  fi
  (cd "$dir" && timeout "$MUT_TIMEOUT" $VERILATOR $VFLAGS --top-module "tb_$bench" -f "tb/$bench/files.f" \
    --Mdir obj -o "Vtb_$bench" > build.log 2>&1) || { echo "$id error: build failed ($dir/build.log)"; return; }
  res=$(run_tests "$dir" "$dir/obj/Vtb_$bench" $(tr ',' ' ' <<< "$tests"))
  case $res in
    killed*) echo "$id $res" ;;
    passed*) echo "$id survived${res#passed}" ;;
    timeout*) echo "$id error: wall-clock $res (no kill)" ;;
    *) echo "$id $res" ;;
  esac
}
export -f run_one run_tests

# Jobs with the slowest bench builds start first.
start=$(date +%s)
order="edge_qualifier top top_small monitor_ctrl capture_stream comparator axil_regs skew_aligner strobe_sampler
  sig_top_c32 sig_top sig_top_c1 sig_frontend sig_gate sig_lfsr meter_top meter_top_c8 meter_top_c6 meter_top_c1
  meter_result meter_divider meter_channel replay_top replay_top_w8 replay_seq replay_timing replay_compare
  busdec_top busdec_top_f4 busdec_cycle busdec_filter busdec_frontend busdec_frontend_f8 romread_top romread_top_a11
  romread_top_a20 romread_top_d16 romread_seq romread_sample romread_check"
ids=$( (awk -F'\t' '$6 != "eqy" { print "base:" $6 }' "$out/list" | sort -u
  awk -F'\t' -v o="$order" 'BEGIN { n = split(o, w, " "); for (k = 1; k <= n; k++) rank[w[k]] = k }
    { print ($6 in rank ? rank[$6] : 99), $1 }' "$out/list" | sort -n -s -k1,1 | cut -d' ' -f2) )
results=$(xargs -P "$jobs" -n 1 bash -c 'run_one "$0"' <<< "$ids" | sort)
echo "$results" > "$out/results"

# Table and verdict. A survivor with a waiver reason (column 8) counts as waived, at most two.
esc() { sed 's/|/\\|/g' <<< "$1"; }
echo "| id | file:line | old text | new text | test | result |"
echo "|---|---|---|---|---|---|"
pass=0 fail=0 waived=0
while IFS=$'\t' read -r id file line old new bench tests waiver; do
  res=$(grep -m1 "^$id " <<< "$results" | cut -d' ' -f2-)
  verdict=${res%% *}
  if [ "$verdict" = survived ] && [ -n "${waiver:-}" ]; then verdict=waived res="waived ($waiver); $res"; fi
  case $verdict in killed | equivalent*) pass=$((pass + 1)) ;; waived) waived=$((waived + 1)) ;; *) fail=$((fail + 1)) ;; esac
  echo "| $id | ${file#rtl/}:$line | \`$(esc "$old")\` | \`$(esc "$new")\` | $tests | $(esc "${res:-no result}") |"
done < "$out/list"
grep '^base:' <<< "$results" | sed 's/^base:/unmodified RTL, bench /'
bfail=$(grep '^base:' <<< "$results" | grep -vc ' passed ')
echo "mutants: $pass killed or equivalent, $fail survived or error, $waived waived (at most 2);" \
  "benches failing on the unmodified RTL: $bfail; $(($(date +%s) - start)) s"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$bfail" -eq 0 ] && [ "$waived" -le 2 ] && [ "$pass" -gt 0 ] &&
  { [ "$selected" -gt 0 ] || [ "$rows" -eq 30 ]; }
exit
}
