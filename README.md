# Gravina-BDT

Gravina-BDT is a fixed-latency boosted-decision-tree trigger processor. It evaluates 256 trees of depth six over
128 fixed-point features, produces up to four class scores and 64 trigger bits, takes a new event every 8 clocks
and places every accept at the same clock offset from its start-of-event marker. The reference flow is ASAP7 with
one core clock at 533 MHz.

## Build and test

The per-commit check is `make ci`, which runs `make lint`, `make test` and `make elab` on the default build and on
the build without the pairwise feature unit, the spy buffer and multi-class scoring. `make lint-units` lints every
module of `rtl/gv.f` alone, and `make test T=<name>` runs one test.

The tools used are:

- Verilator 5.052 (lint and simulation)
- slang (lint)
- Yosys 0.69 with its built-in `read_slang` (elaboration checks)
- Verible (`verible-verilog-format`, through `make format`)
- Python 3.11 with NumPy (test runner and reference computations)

`.ci/run` prepares a Python environment in `build/venv`, checks that the tools are present and runs `make ci`.
Everything generated goes under `build/`.
