# loran_delay

Digital core of a two-microphone acoustic delay meter, in Verilog-2005 with SystemVerilog
checkers and testbenches, for IHP SG13G2 at 50 MHz. It drives two serial 12-bit microphone
ADCs, triggers on a loud impulse, records both channels around the trigger, cross-correlates
them over lags -146..+146 in real time with SRAM accumulators, finds the peak, and reports
the time difference of arrival over a 32-bit APB4 slave.

The specification is in `doc/`: `spec.rst` (units, timing, ports), `registers.rst` (register
map and error rules) and `verification.rst` (test plan, checkers, measured targets).

## Layout

| folder | contents |
|---|---|
| `rtl/` | one module per file, `rtl.f` file list, `loran_delay_defs.vh` shared constants |
| `checkers/` | bound SystemVerilog checkers, `checkers.f` |
| `tests/` | unit benches, top-level bench, NumPy model and generator, SRAM models (see `tests/README.md`) |
| `flow/` | constraints, flow settings, SRAM macro blackboxes |
| `lint/` | Verilator waivers, each with its reason |
| `doc/` | specification |

## Test command

```
make lint test elab
```

- `lint`: Verilator `--lint-only -Wall` and slang on the design and the checkers, Verible's
  format check on every Verilog and SystemVerilog file.
- `test`: every unit and top-level test (see `doc/verification.rst`), fixed seeds, random
  initial state, assertions on; closes with `N passed, N failed`.
- `elab`: Yosys (`read_slang`) reads the whole design and fails on a latch, a combinational
  loop, an undriven or multiply driven net, or a register initial value.

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, Python 3 with NumPy, GNU make.
`.ci/run` checks for them and runs the test command.

## Status

Work in progress; see the known-issues list.

## Known issues

| item | reason |
|---|---|
| formal (SymbiYosys), coverage, mutants, `make pnr` | not yet built: the next stage, after every unit runs at the top level |
