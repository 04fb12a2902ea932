# loran_delay

Digital core of a two-microphone acoustic delay meter, in Verilog-2005 with SystemVerilog
checkers and testbenches, for IHP SG13G2 at 50 MHz. It drives two serial 12-bit microphone
ADCs, triggers on a loud impulse, records both channels around the trigger, cross-correlates
them over lags -146..+146 in real time with SRAM accumulators, finds the peak, and reports
the time difference of arrival over a 32-bit APB4 slave.

The specification is in `doc/`: `spec.rst` (units, timing, ports, resets, RAMs),
`registers.rst` (register map and error rules) and `verification.rst` (test plan, checkers,
formal proofs, measured targets).

## Layout

| folder | contents |
|---|---|
| `rtl/` | one module per file, `rtl.f` file list (simulation and synthesis), `loran_delay_defs.vh` shared constants |
| `checkers/` | bound SystemVerilog checkers, `checkers.f` |
| `tests/` | unit benches, top-level bench, NumPy reference model and stimulus generator, SRAM macro models (see `tests/README.md`) |
| `formal/` | SymbiYosys proofs and their harnesses |
| `flow/` | constraints, OpenROAD flow settings, power grid, SRAM macro blackboxes |
| `lint/` | Verilator waivers, each with its reason |
| `doc/` | specification |

## Test command

```
make lint test elab formal coverage mutants
```

- `lint`: Verilator `--lint-only -Wall` and slang (`-Wextra -Werror`) on the design and on
  the checkers, Verible's format check on every Verilog and SystemVerilog file.
- `test`: every unit and top-level test of `doc/verification.rst`, fixed seeds, random
  initial state, all checkers bound with assertions on, a cycle watchdog in every bench;
  closes with `N passed, N failed`.
- `elab`: Yosys (`read_slang`) reads the whole design and fails on a latch, a combinational
  loop, an undriven or multiply driven net, or a register initial value.
- `formal`: SymbiYosys k-induction proofs of the start period and frame, record overrun,
  once-per-arm trigger, lag sweep and APB handshake; closes with `formal: N proven, M failed`.
- `coverage`: every test rebuilt with Verilator's line and branch coverage; fails under 90 %
  of the RTL's lines or branches, or on a checker cover property never hit (waivers, each
  with its reason, in `tests/coverage_waivers.txt`).
- `mutants`: 30 deliberate one-line faults (`tests/mutants/mutants.tsv`), each planted in a
  copy of the tree and run against the test that must kill it; fails on a survivor the table
  does not waive, or on a mutant that does not build or run.

Also: `make run-NAME` (one test), `make lint-unit UNIT=module`, `make synth` and `make pnr`
(the OpenROAD flow on IHP SG13G2; need `FLOW_HOME` and `PDK_ROOT` set).

`.ci/run` runs the whole command in about 27 minutes on an 8-core machine (lint, test, elab
and formal about 11 of them; the top-level tests and the mutants are the long parts).

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, SymbiYosys with yices, Python 3
with NumPy, GNU make. `.ci/run` checks for them and runs the test command; it fails when one
is missing.

## Measured targets

The targets are the requirements' figures. Each figure below was printed by `make test`
(lines starting `MEASURE`) in the named test.

| target | figure | measured in |
|---|---|---|
| start period exactly 1136 clocks, zero jitter across reset and re-arm | 1136 / 1136 clocks (min / max) over 9489 periods with hard resets, soft resets and re-arms; first start on the first clock after reset release | `make test`: top_resets, adc_if_basic, adc_if_errors, adc_if_lead2, adc_if_lead7 |
| 293 consecutive lag updates a sweep, pipeline latency under 16 clocks | 7 clocks from the sample strobe to the first write-back; 293 consecutive write-backs on every sweep (3236 sweeps at the top, 4884 in the unit tests) | `make test`: top_impulse, corr_random, corr_corners |
| reported lag equals the model's in at least 95 % of the fixed-seed noisy impulse pairs, misses printed | 40 of 40 (100 %); 35 of 40 equal the generated delay, the 5 others printed as misses | `make test`: top_stats |
| correlation values bit for bit on every case | all 293 values of every measurement equal the model's | `make test`: top_impulse, top_corners, top_stats, top_aborts, corr_random, corr_corners |

Other figures:

| what | figure | measured by |
|---|---|---|
| RTL line and branch coverage (goal 90 %) | 100 % of lines, 100 % of branches; every checker cover point hit | `make coverage` |
| mutants | 28 of 30 killed, 2 waived as equivalent (reasons in the table) | `make mutants` |
| formal proofs | 5 of 5 proven (k-induction) | `make formal` |
| layout, one run of the flow on IHP SG13G2 | every net routed, no router DRC violation, setup slack +9.09 ns at the slow corner (20 ns clock); hold slack -0.14 ns at the fast corner on 129 SRAM input pins (see known issues); 0.43 mm2 design area on a 1.2 mm square die | `make pnr` (not part of the test command) |

## Known issues

| item | reason |
|---|---|
| hold at the fast corner after routing: -0.14 ns on 129 SRAM data and address pins | the flow repairs hold against global-route parasitics and finds none; detailed routing adds the rest. A second run with a 0.25 ns hold margin stopped at clock-tree synthesis on the repair-buffer limit. Two attempts made; the best figure is the one above. Setup meets with 9 ns to spare |
| gate-level simulation of the synthesized netlist (one top-level test, start from X in Icarus) | not yet built |
| no bench reads BUF_DATA on the clock right after an ARM write | the register-rule checker asserts the refusal, but no test drives that access, so the property is not exercised there |
| HOLDOFF = 65535 (saturation of the sample count since ARM) | not simulated: it needs 26 M clocks at the shortest sample spacing; the saturating counter is read, not tested |
| companion blocks (UART streamer, four-channel variant, PDM front end, quadrature counter, display driver) | not yet built: they follow the first release, each as its own top with its own tests |
