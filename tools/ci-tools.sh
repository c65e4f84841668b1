# Sourced by .ci/run: every tool a check uses must be present, or the run fails here.
for tool in verilator slang verible-verilog-format gatesyn poppy sby yosys yosys-abc yices-smt2 g++ make \
  python3 timeout nproc; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool" >&2
    exit 1
  fi
done
verilator --version
slang --version | head -1
gatesyn --version | head -1
poppy --version 2>&1 | head -1 || true
yosys -V
