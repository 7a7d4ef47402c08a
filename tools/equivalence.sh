#!/usr/bin/env bash
# One eqcheck job in DIR, whose in/ holds golden.v, golden.v.boxes and net.v (and stages/ for
# the step rtl), judged against what the caller expects:
#   equivalence.sh DIR STEP EXPECT BUDGET THREADS TOP CLOCKS LIB...
# STEP rtl: golden.v is gatesyn's reference of the RTL, registers free (mode replace).
# STEP rtl-paired: golden.v is that reference as scripts/paired_reference.py writes it, with
#   a gate-level register named as each flip-flop of the netlist, registers paired by name.
# STEP paired: golden.v is a netlist, registers paired by name with the same polarity.
# EXPECT equal passes on exit 0 alone. EXPECT different passes on exit 1 with a difference,
# its witness and a trace. No verdict within BUDGET seconds of wall time fails either way.
set -eo pipefail

dir=$1
step=$2
expect=$3
budget=$4
threads=$5
top=$6
clocks=$7
shift 7

quote_list() {
  local items=()
  for item in "$@"; do items+=("'$item'"); done
  local IFS=,
  echo "[${items[*]}]"
}

cd "$dir"
rm -f eq.out eq.log report.json trace.vcd result.txt
{
  echo "input_paths:"
  echo "  - ['in/golden.v', 'in/golden.v.boxes']"
  echo "  - ['in/net.v', 'in/golden.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: $(quote_list "$@")"
  case $step in
    rtl)
      echo "mode: replace"
      echo "golden_x: free"
      echo "coarse_cells: true"
      echo "hints: ['in/stages']"
      ;;
    rtl-paired)
      echo "registers: paired"
      echo "polarity: same"
      echo "golden_x: free"
      echo "coarse_cells: true"
      echo "fine_cells: golden"
      ;;
    paired)
      echo "registers: paired"
      echo "polarity: same"
      ;;
    *)
      echo "equivalence: unknown step $step" >&2
      exit 2
      ;;
  esac
  # shellcheck disable=SC2086
  echo "clock: $(quote_list $clocks)"
  echo "control_rule: off"
  echo "budget_wall_s: $budget"
  echo "threads: $threads"
  echo "report_json: 'report.json'"
  echo "log_file: 'eq.log'"
  echo "trace_vcd: 'trace.vcd'"
} > job.yaml

# the checker's own budget, and a hard stop behind it in case the budget is overrun
start=$(date +%s)
code=0
timeout --kill-after=60 $((budget + 300)) eqcheck --config job.yaml > eq.out 2>&1 || code=$?
wall=$(($(date +%s) - start))
verdict=$(grep -o 'Verdict: .*' eq.out | tail -n 1 || true)

case $expect in
  equal)
    if [ "$code" -eq 0 ]; then
      result="PASS equal"
    else
      result="FAIL exit $code, expected 0: ${verdict:-no verdict}"
    fi
    ;;
  different)
    witness=$(python3 - <<'EOF' 2>/dev/null || true
import json
report = json.load(open("report.json"))
differences = report["comparison"]["differences"]
if report["comparison"]["differences_found"] > 0 and differences and differences[0].get("witness"):
    first = differences[0]
    print(f"{first['golden']} after {first.get('frames', '?')} frame(s)")
EOF
)
    if [ "$code" -eq 1 ] && [ -n "$witness" ] && [ -s trace.vcd ]; then
      result="PASS different at $witness, trace.vcd"
    else
      result="FAIL exit $code, expected 1 with a counterexample: ${verdict:-no verdict}"
    fi
    ;;
  *)
    echo "equivalence: unknown expectation $expect" >&2
    exit 2
    ;;
esac

echo "$(basename "$dir"): $result, $wall s of wall time, budget $budget s" | tee result.txt
case $result in
  PASS*) exit 0 ;;
  *) exit 1 ;;
esac
