#!/bin/sh
# =============================================================================
# equiv.sh
# Routed unit netlist proved against its RTL
# =============================================================================

# usage: equiv.sh TOP DIR NETLIST CLOCKS LIBS FLISTS FILES LIBDIRS [STAGES [BOXES]]
set -eu
top=$1
dir=$2
netlist=$3
clocks=$4
libs=$5
flists=$6
files=$7
libdirs=$8
stages=${9:-}
boxes=${10:-}

# The checker refuses paths through links and inputs in its own folder.
rm -rf "$dir"
mkdir -p "$dir/ref" "$dir/net"
dir=$(cd "$dir" && pwd -P)
result=$dir/result.txt

# =============================================================================
# Reference from the RTL
# =============================================================================

set --
for lib in $libs; do
  set -- "$@" --lib "$lib"
done
set -- "$@" --findings "$dir/ref/findings.txt" -o "$dir/ref/ref.v"
for flist in $flists; do
  set -- "$@" -F "$flist"
done
set -- "$@" $files
for libdir in $libdirs; do
  set -- "$@" -y "$libdir"
done
for box in $boxes; do
  set -- "$@" --blackbox "$box"
done
if ! gatesyn ref --top "$top" "$@" +libext+.sv > "$dir/ref/ref.log" 2>&1; then
  echo "refused: reference not written, see ref/ref.log" > "$result"
  exit 4
fi

# Modules proved on their own are compared at their pins, so their netlists are left out.
if [ -n "$boxes" ]; then
  awk -v boxes="$boxes" '
    BEGIN { split(boxes, names, " "); for (i in names) boxed[names[i]] = 1 }
    /^module / { name = $2; sub(/\(.*/, "", name); skip = (name in boxed) }
    !skip { print }
    /^endmodule/ { skip = 0 }' "$netlist" > "$dir/net/netlist.v"
else
  cp "$netlist" "$dir/net/netlist.v"
fi

# Synthesis stages, where synthesis kept them, only guide the search.
if [ -n "$stages" ] && [ -d "$stages" ]; then
  cp -r "$stages" "$dir/net/stages"
fi

# =============================================================================
# Job
# =============================================================================

x_findings=no
if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$dir/ref/findings.txt"; then
  x_findings=yes
fi

quote_list() {
  printf "["
  separator=""
  for word in $1; do
    printf "%s'%s'" "$separator" "$word"
    separator=", "
  done
  printf "]"
}

write_job() {
  echo "input_paths:"
  echo "  - ['ref/ref.v', 'ref/ref.v.boxes']"
  echo "  - ['net/netlist.v', 'ref/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: $(quote_list "$libs")"
  echo "mode: replace"
  echo "golden_x: $1"
  echo "coarse_cells: true"
  echo "clock: $(quote_list "$clocks")"
  if [ "$(echo $clocks | wc -w)" -gt 1 ]; then
    echo "control_rule: off"
  fi
  if [ -d "$dir/net/stages" ]; then
    echo "hints: ['net/stages']"
  fi
  echo "budget_wall_s: 1800"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
}

# =============================================================================
# Proof
# =============================================================================

# Only exit 0 is a proof. Exit 2 is no answer and can hide a real fault.
# An x of the RTL is first held to whatever value it takes. Only where that fails and the findings
# show an x is it taken as don't care, and the verdict says so.
cd "$dir"
golden_x=free
write_job $golden_x > job.yaml
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
if [ $status -eq 1 ] && [ $x_findings = yes ]; then
  golden_x=dont_care
  write_job $golden_x > job.yaml
  status=0
  eqcheck --config job.yaml > run.log 2>&1 || status=$?
fi
case $status in
  0) verdict="proved" ;;
  1) verdict="not equivalent" ;;
  2) verdict="no answer" ;;
  3) verdict="netlist refused" ;;
  4) verdict="job or reference refused" ;;
  *) verdict="checker failed to run" ;;
esac
if [ "$golden_x" = dont_care ]; then
  verdict="$verdict (x of the RTL as don't care)"
fi
if [ "$(echo $clocks | wc -w)" -gt 1 ]; then
  verdict="$verdict (clock crossings unchecked)"
fi
echo "$verdict, exit $status" > "$result"
grep -i 'verdict' run.log | tail -1 >> "$result" || true
exit $status
