#!/usr/bin/env bash
# =============================================================================
# check_tools.sh : fail when a tool of the flow is missing
# =============================================================================
set -u

absent=()
for tool in poppy gatesyn laypnr eqcheck verilator slang verible-verilog-format; do
  command -v "$tool" >/dev/null 2>&1 || absent+=("$tool")
done
if [ "${#absent[@]}" -ne 0 ]; then
  echo "error: this machine lacks ${absent[*]}, which the flow needs (see tools/README.rst)" >&2
  exit 1
fi
