#!/usr/bin/env bash
# Runs every test line on its coverage build, merges the data with verilator_coverage and reports line and
# branch coverage per RTL file (rtl/ without the SRAM model), instances of a module merged, and the cover
# points. Fails below 90%, on a failed test or a wrong waiver, and if a cover point is missing or never hit.
set -u
cov=$1 known=$2 waivers=$3
shift 3
[ $# -gt 0 ] || { echo "coverage: no test list"; exit 1; }
min=90
rm -rf "$cov/data" "$cov/annotate" && mkdir -p "$cov/data"
# Same runner and pass rule as make test; each line writes its own coverage file.
grep -hvE '^\s*(#|$)' "$@" | awk -v d="$cov/data" '{print $0, "+verilator+coverage+file+" d "/" $2 ".dat"}' \
  > "$cov/tests.txt"
tests/run_tests.sh "$cov" "$known" "$cov/tests.txt" | grep -v 'runs: TARGET'
tests_ok=${PIPESTATUS[0]}
for data in "$cov/data"/*.dat; do  # only passing runs count
  log=$cov/logs/$(basename "$data" .dat).log
  grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log" \
    || { rm "$data"; echo "not counted: $log"; }
done
ls "$cov/data"/*.dat > /dev/null 2>&1 || { echo "coverage: no passing run"; exit 1; }
verilator_coverage --write "$cov/all.dat" "$cov/data"/*.dat
# RTL points only, keyed without the instance path and parameter suffix; points that start in a waived range
# go to waived.dat. A waiver that matches no point, or a point some test reached, is wrong: fail.
awk -F '\001' -v wf="$waivers" -v kept="$cov/rtl_raw.dat" -v waived="$cov/waived.dat" '
  BEGIN { while ((getline w < wf) > 0) if (w !~ /^[[:space:]]*(#|$)/) {
            split(w, a, " "); split(a[2], r, "[-:]"); n++
            wfile[n] = a[1]; lo[n] = r[1]; hi[n] = r[2]; kind[n] = r[3]; text[n] = w }
          print "# SystemC::Coverage-3" > kept; print "# SystemC::Coverage-3" > waived }
  /^C / { key = ""; f = ""; o = ""; line = 0
          for (i = 2; i <= NF; i++) { split($i, kv, "\002"); if (kv[1] == "h") continue
            if (kv[1] == "f") f = kv[2]; if (kv[1] == "l") line = kv[2] + 0; if (kv[1] == "o") o = kv[2]
            if (kv[1] == "page") sub(/__.*/, "", $i); key = key "\001" $i }
          if (f !~ /^rtl\// || f ~ /^rtl\/model\//) next
          if (key !~ /\047 [0-9]+$/) key = key "\047 " substr($0, match($0, /[0-9]+$/))
          count = substr(key, match(key, /[0-9]+$/)) + 0; hit = 0
          for (k = 1; k <= n; k++)
            if (f == wfile[k] && line >= lo[k] && line <= hi[k] && (kind[k] == "" || kind[k] == o)) hit = k
          if (!hit) { print "C \047" key > kept; next }
          print "C \047" key > waived; points[hit]++; if (count > 0) reached[hit]++ }
  END { for (k = 1; k <= n; k++) if (!points[k] || reached[k]) { bad = 1
          why = points[k] ? "holds a point a test reached" : "matches no point"
          print "coverage: waiver " why ": " text[k] }
        exit bad }' "$cov/all.dat" || waivers_ok=1
verilator_coverage --write "$cov/rtl.dat" "$cov/rtl_raw.dat"
verilator_coverage --write-info "$cov/rtl.info" "$cov/rtl.dat"
verilator_coverage --annotate "$cov/annotate" --annotate-min 1 "$cov/rtl.dat" > /dev/null
summary() {
  verilator_coverage --report summary "$1" | awk -F ':' '$1 ~ /^ *(line|branch) *$/ { gsub(/ /, "", $1)
    v = $2; gsub(/ /, "", v); sub(/%/, "% ", v); if (v ~ /\(0\/0\)/) v = "no point"
    printf "  %-7s%-18s", $1, v }'
}
echo "coverage per RTL file, instances merged (line: Verilator's block points; branch: if/else/case/?:"
echo "arms; source lines: lines inside those blocks, from the lcov data):"
# The RTL files of a block's file list (nested -f lists followed), without the SRAM model.
rtl_files() { local line; while read -r line; do case $line in
  -f\ *) rtl_files "${line#-f }" ;; rtl/model/*) ;; rtl/*.sv) echo "$line" ;; esac; done < "$1"; }
only_files() { grep -a "^#$(printf '\\|\x01f\x02%s\x01' "$@")" "$cov/rtl.dat"; }
for f in $(for list in ${COV_FILELISTS:-rtl/sim.f}; do rtl_files "$list"; done | awk '!seen[$0]++'); do
  only_files "$f" > "$cov/file.dat"
  lines=$(awk -F '[:,]' -v f="$f" '/^SF:/ { on = ($2 == f) } on && /^DA:/ { n++; h += ($3 > 0) }
    END { if (n) print "  source lines " h "/" n }' "$cov/rtl.info")
  if grep -aq '^C' "$cov/file.dat"; then printf '%-26s%s%s\n' "$f" "$(summary "$cov/file.dat")" "$lines"
  else printf '%-26s  no coverage point in the merged data\n' "$f"; fi
done
printf '%-26s%s  source lines %s\n' "RTL total" "$(summary "$cov/rtl.dat")" \
  "$(awk -F '[:,]' '/^DA:/ { n++; h += ($3 > 0) } END { print h "/" n }' "$cov/rtl.info")"
echo "uncovered points (source marked in $cov/annotate):"
listing() {  # one point a line: file:line type name count
  tr '\001\002' '|=' | awk -F '|' '{ delete v
    for (i = 2; i <= NF; i++) { split($i, kv, "="); v[kv[1]] = kv[2] }
    print "  " v["f"] ":" v["l"] " " v["t"] " " v["o"] v["bin"] " hit " substr($0, match($0, /[0-9]+$/)) }'
}
grep -a "' 0$" "$cov/rtl.dat" | listing
verilator_coverage --write "$cov/waived_merged.dat" "$cov/waived.dat"
echo "excluded: $(grep -ac '^C' "$cov/waived_merged.dat") points in" \
  "$(grep -cvE '^\s*(#|$)' "$waivers") ranges, each with its reason in $waivers"
# The test plan's cover points: SVA cover properties (user) and covergroup bins, anywhere in rtl/ and tb/. A
# point is one source point (file, line, name), summed over its instances in every bench: a parameter set or a
# bench in which a point cannot occur (for example one channel, or a saturation only a unit bench reaches) does
# not count against it; the instances that never hit it are counted on its line.
covers=$(grep -aE $'\x01t\x02(user|covergroup)\x01' "$cov/all.dat" | tr '\001\002' '|=' | awk -F '|' '
  { delete v; for (i = 2; i <= NF; i++) { split($i, kv, "="); v[kv[1]] = kv[2] }
    n = substr($0, match($0, /[0-9]+$/)) + 0; k = v["f"] ":" v["l"] " " v["t"] " " v["o"] v["bin"]
    if (!(k in sum)) order[++keys] = k
    sum[k] += n; inst[k]++; if (n == 0) zero[k]++ }
  END { for (i = 1; i <= keys; i++) { k = order[i]
          printf "  %s hit %d in %d instance(s)%s\n", k, sum[k], inst[k], zero[k] ? ", " zero[k] " with 0" : "" } }')
echo "cover points: $(grep -c . <<< "$covers") defined, $(grep -c ' hit 0 in ' <<< "$covers") never hit"
[ -z "$covers" ] || echo "$covers"
status=0
if [ -z "$covers" ]; then echo "coverage: no cover point exists (no SVA cover, no covergroup)"; status=1; fi
if grep -q ' hit 0 in ' <<< "$covers"; then echo "coverage: a cover point was never hit"; status=1; fi
# Each block on its own must reach the minimum (a block's total is over its own file list).
for list in ${COV_FILELISTS:-rtl/sim.f}; do
  only_files $(rtl_files "$list") > "$cov/block.dat"
  printf '%-26s%s\n' "block $list" "$(summary "$cov/block.dat")"
  verilator_coverage --report summary "$cov/block.dat" | awk -F ':' -v min=$min -v b="$list" '
    $1 ~ /^ *(line|branch) *$/ { gsub(/ /, "", $1); pct = $2 + 0; seen++
      if (pct < min) { print "coverage: " b " " $1 " " pct "% is below " min "%"; bad = 1 } }
    END { if (seen < 2) { print "coverage: no line or branch figure for " b; bad = 1 }; exit bad }' || status=1
done
[ "${waivers_ok:-0}" -eq 0 ] || status=1
[ "$tests_ok" -eq 0 ] || { echo "coverage: a test failed"; status=1; }
[ "$status" -eq 0 ] && echo "coverage: line and branch at or above $min%, every cover point hit"
exit $status
