#!/bin/sh
# =============================================================================
# equiv_netlist.sh
# Routed netlist proved against the synthesized netlist
# =============================================================================

# usage: equiv_netlist.sh TOP DIR NETLIST GOLDEN CLOCKS LIBS
set -eu
top=$1
dir=$2
netlist=$3
golden=$4
clocks=$5
libs=$6

# The checker refuses paths through links and inputs in its own folder.
rm -rf "$dir"
mkdir -p "$dir/golden" "$dir/net"
dir=$(cd "$dir" && pwd -P)
cp "$golden" "$dir/golden/netlist.v"
cp "$netlist" "$dir/net/netlist.v"

quote_list() {
  printf "["
  separator=""
  for word in $1; do
    printf "%s'%s'" "$separator" "$word"
    separator=", "
  done
  printf "]"
}

cd "$dir"
{
  echo "input_paths:"
  echo "  - ['golden/netlist.v']"
  echo "  - ['net/netlist.v']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: $(quote_list "$libs")"
  echo "mode: replace"
  echo "clock: $(quote_list "$clocks")"
  echo "budget_wall_s: 1800"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} > job.yaml

# Only exit 0 is a proof. Exit 2 is no answer and can hide a real fault.
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
case $status in
  0) verdict="proved" ;;
  1) verdict="not equivalent" ;;
  2) verdict="no answer" ;;
  3) verdict="netlist refused" ;;
  4) verdict="job or golden refused" ;;
  *) verdict="checker failed to run" ;;
esac
echo "$verdict, exit $status" > result.txt
grep -i 'verdict' run.log | tail -1 >> result.txt || true
exit $status
