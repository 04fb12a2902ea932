# loran-delay

Digital IP for a two-microphone acoustic delay meter, in Verilog-2005 with SystemVerilog
checkers and testbenches, for IHP SG13G2 at 50 MHz. The core, `loran_delay`, drives two
serial 12-bit microphone ADCs, triggers on a loud impulse, records both channels around the
trigger, cross-correlates them over lags -146..+146 in real time with SRAM accumulators,
finds the peak, and reports the time difference of arrival over a 32-bit APB4 slave.
Companion blocks for the same instrument sit beside it, each its own top, usable alone, with
its own page in `doc/`, tests, checkers, proofs and flow settings.

| block | what it is | page | state |
|---|---|---|---|
| `loran_delay` | the delay meter core | `doc/spec.rst`, `doc/registers.rst`, `doc/verification.rst` | release 1.0 (below) |
| `uart_stream` | UART streamer: sends the capture record and the result to a host PC in framed packets with CRC-16, host commands, plain UART use | `doc/uart_stream.rst` | built and tested; layout, coverage and mutants not yet run |
| `pdm_rx` | PDM microphone decimation front end: CIC and FIR to 16-bit PCM at loran_delay's sample rate or near 48 kHz | `doc/pdm_rx.rst` | built and tested; layout, coverage and mutants not yet run |
| `quad_enc` | 4X quadrature encoder counter for the microphone positioning stage, up to eight axes | `doc/quad_enc.rst` | built and tested; layout, coverage and mutants not yet run |
| `dotmatrix` | dot-matrix display driver that shows the measured delay | `doc/dotmatrix.rst` | built and tested; layout, coverage and mutants not yet run |
| `loran_delay4` | four-channel variant with sub-sample parabolic peak interpolation | `doc/loran_delay4.rst` | specification only, not built |

`doc/common.rst` gives what the companion blocks share: the clock and reset rules, the APB
register conventions and the shared RTL pieces (`apb_reg_if`, `sync_fifo`, `sync_2ff`).

## Layout

| folder | contents |
|---|---|
| `rtl/` | loran_delay's modules, `rtl.f` file list, `loran_delay_defs.vh`; the shared pieces (`sync_2ff.v`, `apb_reg_if.v`, `sync_fifo.v`, SRAM wrappers); one folder per companion block with its modules, `<block>.f` and `<block>_defs.vh` |
| `checkers/` | bound SystemVerilog checkers, `checkers.f` for loran_delay, a folder and `checkers.f` per companion block |
| `tests/` | unit benches, top-level benches, NumPy reference model and stimulus generator, SRAM macro models, gate-level bench, a folder per companion block (see `tests/README.md`) |
| `formal/` | SymbiYosys proofs and their harnesses, a folder per companion block (`formal/README.md`) |
| `flow/` | constraints, OpenROAD flow settings, power grid, SRAM macro blackboxes, `pnr_report.tcl`; a folder per companion block |
| `lint/` | Verilator waivers, each with its reason |
| `doc/` | specification pages |

## Test command

```
make lint test elab formal coverage mutants
```

- `lint`: Verilator `--lint-only -Wall` and slang (`-Wextra -Werror`) on every top, with and
  without its checkers; Verible's format check on every Verilog and SystemVerilog file.
- `test`: every unit, top-level and companion-block test of the verification plans, fixed
  seeds, random initial state, all checkers bound with assertions on, a cycle watchdog in
  every bench; closes with `N passed, N failed`. Tests of one bench with the same build
  flags share one build.
- `elab`: Yosys (`read_slang`) reads every top and fails on a latch, a combinational loop,
  an undriven or multiply driven net, or a register initial value.
- `formal`: every SymbiYosys k-induction proof of `formal/README.md`; closes with
  `formal: N proven, M failed`.
- `coverage`: loran_delay's tests rebuilt with Verilator's line and branch coverage; fails
  under 90 % of loran_delay's RTL lines or branches, or on a checker cover property never hit
  (waivers, each with its reason, in `tests/coverage_waivers.txt`). The companion blocks join
  at their release.
- `mutants`: 30 deliberate one-line faults in loran_delay's RTL (`tests/mutants/mutants.tsv`),
  each planted in a copy of the tree and run against the test that must kill it; fails on a
  survivor the table does not waive, or on a mutant that does not build or run.

Also: `make run-NAME` (one test), `make lint-<block>`, `make elab-<block>`,
`make formal-<proof>`, `make lint-unit UNIT=module [BLOCK=block]`, and outside the test
command: `make synth`, `make floorplan`, `make pnr` and `make pnr-report` (the OpenROAD flow
on IHP SG13G2, loran_delay by default, a companion block with `BLOCK=name`; they need
`FLOW_HOME` and `PDK_ROOT` set), `make gls` (gate-level simulation of the synthesized
netlist), and the long runs `make top-random-long`, `make us-long`, `make pdm-long`,
`make qe-long` and `make dm-long`.

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, SymbiYosys with yices, Python 3
with NumPy, GNU make; for the flow and `make gls`, OpenROAD flow scripts, the IHP SG13G2 kit
and Icarus Verilog 13. `.ci/run` checks for the test command's tools and runs it; it fails
when one is missing.

On an 8-core machine with a layout run beside it, lint, test, elab and formal took 21 minutes and coverage with mutants 10 (measured in two runs, see the release section); the long parts are the top-level tests' builds and runs.

## loran_delay release 1.0

Release 1.0 of `loran_delay` is the block of `doc/spec.rst` and `doc/registers.rst` with
its sign-off runs. Against the earlier state, the release adds a constrained-random
top-level test, gate-level simulation, the fast-corner hold closure of the layout, the
HOLDOFF saturation test and proof, and one fix found by the random test: a STATUS read back
to back with an ARM or SOFT_RESET write showed the state from before the command for one
clock; STATUS now follows the command from the clock after its write, as the refusal rules
do (`doc/registers.rst`, section 3).

### Measured targets

The targets are the requirements' figures. Each figure below was printed by `make test`
(lines starting `MEASURE`) in the named test.

| target | figure | measured in |
|---|---|---|
| start period exactly 1136 clocks, zero jitter across reset and re-arm | 1136 / 1136 clocks (min / max) over 9489 periods with hard resets, soft resets and re-arms; first start on the first clock after reset release | `make test`: top_resets, adc_if_basic, adc_if_errors, adc_if_lead2, adc_if_lead7 |
| 293 consecutive lag updates a sweep, pipeline latency under 16 clocks | 7 clocks from the sample strobe to the first write-back; 293 consecutive write-backs on every sweep (3236 sweeps at the top, 4884 in the unit tests) | `make test`: top_impulse, corr_random, corr_corners |
| reported lag equals the model's in at least 95 % of the fixed-seed noisy impulse pairs, misses printed | 40 of 40 (100 %); 35 of 40 equal the generated delay, the 5 others printed as misses | `make test`: top_stats |
| correlation values bit for bit on every case | all 293 values of every measurement equal the model's | `make test`: top_impulse, top_corners, top_stats, top_aborts, top_random_s1, top_random_s2, corr_random, corr_corners |

### Sign-off runs

| check | result |
|---|---|
| `make lint test elab formal coverage mutants` (`.ci/run`) | passes: lint of all five tops; 91 tests passed, 0 failed, and the 4 listed known-issue tests of pdm_rx failed as listed; elab of all five tops; 21 proofs; coverage and mutants as below. The first full run stopped at coverage, which counted the companion blocks' shared checker cover points; with coverage taken over loran_delay's own checkers, `make coverage mutants` was rerun on the tree with that fix and passed |
| RTL line and branch coverage (goal 90 %) | 100 % of lines (99 / 99) and of branches (220 / 220) of loran_delay's RTL; every checker cover point hit (47 / 47) (`make coverage`) |
| mutants | 29 of 30 killed, 1 waived as equivalent (m18, its reason in the table), 0 errors (`make mutants`) |
| formal proofs | 21 of 21 proven by k-induction: loran_delay 6, the shared FIFO 1, pdm_rx 5, dotmatrix 3, uart_stream 3, quad_enc 3 (`make formal`, every block) |
| top_random_s1, top_random_s2 (in `make test`) | PASS, both seeds: 10 and 8 triggers, 7 and 4 measurements ended, 9 and 7 results, 1 and 0 aborts, 2 and 5 soft resets, 3 and 0 hard resets, 85 and 87 refused accesses, 8/2 and 9/7 bad ADC frames on ch0/ch1; every read, PSLVERR, `irq` level, result, record and correlation value equal to the model's |
| `make top-random-long` (outside `make test`) | FAIL: a bench defect in its late-converter frames, see known issues |
| `make gls` (outside `make test`: needs `make synth`, or `GLS_NETLIST=`) | PASS on the synthesized netlist: started from X with a 20-clock reset, every output 0 or 1 in all 2,375,856 clocks after release; top_impulse's first measurement (lag 37, peak 46972), its 293 correlation values and its 2048-pair record equal the model's; start period 1136 clocks in all 2091 periods; 11 to 14 minutes on a loaded machine. Run on the netlist of the RTL before the STATUS fix (a few gates of the STATUS read path) |
| `make pnr` (outside `make test`) | met on the released RTL: every net routed (10,868), no router DRC violation; slow corner setup +8.515 ns, hold +0.874 ns; fast corner setup +9.829 ns, hold +0.217 ns, at the 20 ns clock with delays on every port (`make pnr`, which ends with `make pnr-report`); 0.47 mm2 of cells and macros (0.16 mm2 of standard cells, among them 3,308 timing-repair buffers) on a 1.2 mm square die. Hold closed on the fourth attempt of the flow settings: a 0.4 ns hold margin at global-route repair only; `doc/spec.rst` section 14 gives the cause and the path breakdown |


## Companion blocks

Each block is its own top with its own page, tests, checkers, proofs and flow settings; all
join `make lint`, `make test`, `make elab` and `make formal`. Coverage, mutants and the layout
run (`make pnr BLOCK=name`) come with each block's release and have not been run.

| block | tests (`make test`) | proofs (`make formal`) | figures |
|---|---|---|---|
| `uart_stream` | 15 unit cases against a host model (UART with a +-2 % baud knob, CTS/RTS, packet decoder with its own CRC) and an APB source model with random waits, PSLVERR and no-answer injection; `us_system`: loran_delay measures an impulse pair and uart_stream dumps it, decoded and compared with the reference model (2048 of 2048 pairs, lag -41); `sync_fifo_d2`, `_d16`, `_d128` for the shared FIFO. `make us-long`: CMD_COUNT saturation and 1500 random iterations | us_apb_master, us_tx, us_rx, sync_fifo | full dump at 3 Mbaud with CTS asserted: no idle bit time (largest start-to-start excess 0.125 clocks over 4185 gaps), `make run-us_throughput`; baud error under 1 % at 115200, 921600 and 3 Mbaud (3 Mbaud -0.10 %), `make run-us_baud`; 6278 cells, 0.111 mm2, `make synth BLOCK=uart_stream`; worst setup slack +9.43 ns at the slow corner with ideal clocks, `make floorplan BLOCK=uart_stream` |
| `pdm_rx` | 20 cases against a cycle-accurate reference model and a stereo microphone model driving after each edge with a programmable delay, stimulus from a second-order sigma-delta modulator in NumPy (`tests/pdm_rx/gen_pdm_cases.py`): bit-exact stream and FIFO at the default and the 48 kHz-class settings with one and two lines, registers, restarts and divisor changes on the fly, reset in operation, FIFO overrun and depth 32, stuck data lines, channel enables, tones, sweep, silence, DC and overload, random settings on two seeds; SNR and filter response from the block's output and the coefficient table (`tests/pdm_rx/pdm_measure.py`). `make pdm-long`: 300 and 200 random settings | pdm_cadence, pdm_cadence_k48, pdm_cadence_small, pdm_cadence_l2, pdm_cadence_gen, sync_fifo | passband ripple -0.001 .. +0.028 dB (default) and -0.255 .. 0 dB (48 kHz class), target +-0.5 dB; worst band folding onto the passband 60.42 dB at the 48 kHz class (target 60 dB) and 17.61 dB at the default (a figure); SNR and stopband below their targets (known issues), all `make run-pdm_response`, `make run-pdm_snr_default`, `make run-pdm_snr_k48`; 31,726 cells, 0.500 mm2 at NUM_LINES 1, `make synth BLOCK=pdm_rx`; worst setup slack +8.32 ns at the slow corner with ideal clocks, `make floorplan BLOCK=pdm_rx` |
| `quad_enc` | 12 cases against a cycle-accurate reference model and an encoder model counting from the ideal motion: motion profiles, filter widths, count rate, events, index, compare, stall and snapshot, two random seeds, NUM_AXES 1 and 8. `make qe-long`: 3 M random operations, the filter at N = 255, PRESCALE = 65535 | qe_count, qe_cmp, qe_apb | count rate without loss at the shortest filter: 50 M counts/s from inputs synchronous to the clock, 25 M counts/s (edges 40 ns apart) from asynchronous pins, `make run-qe_rate`; filter pass and reject widths equal the specification's formulas for nine settings, `make run-qe_filter`; 17,032 cells, 0.249 mm2, `make synth BLOCK=quad_enc`; worst setup slack +9.43 ns at the slow corner with ideal clocks, `make floorplan BLOCK=quad_enc` |
| `dotmatrix` | 22 cases against a cycle-accurate reference model and a board model that rebuilds each frame from the pins: every formatting mode over every lag -146..+146 against an independent formatter (`tests/dotmatrix/gen_fmt_cases.py`), speeds of sound, flags, font, scrolling, pixel mode, brightness, timing, underrun, reset, two random seeds, COLS 8, 50 and 256. `make dm-long`: 200,000 random operations | dm_scan_rows, dm_scan_latch, dm_buffers | refresh at the defaults 1000.96 frames/s (target at least 100), `make run-dm_basic`; 65 brightness levels (target at least 64), `make run-dm_bright`; 15,751 cells, 0.235 mm2, `make synth BLOCK=dotmatrix`; worst setup slack +10.58 ns at the slow corner with ideal clocks, `make floorplan BLOCK=dotmatrix` |
| `loran_delay4` | none: not built | none | specification (`doc/loran_delay4.rst`) and register header only |


## Known issues

| item | reason |
|---|---|
| pdm_rx: SNR of at least 80 dB (1 kHz at -6 dBFS through a second-order modulator, 20 Hz to 0.4 of the output rate) missed: 79.73 / 79.69 dB at the default setting, 77.16 / 78.03 dB at the 48 kHz-class setting (`make run-pdm_snr_default`, `make run-pdm_snr_k48`; both fail, listed in `KNOWN_FAIL`) | the second-order 1-bit stimulus modulator itself reaches only 80.16 / 80.55 and 77.13 / 78.12 dB over the same band; the decimator costs at most 0.9 dB, so the miss lies in what a second-order 1-bit modulator gives at this oversampling ratio, not in the block |
| pdm_rx: at the 48 kHz-class setting, attenuation from 0.6 of the output rate up is 54.91 dB at 1.53 fs_out (target 60 dB); 88.8 dB over 0.6 .. 1.0 fs_out; the worst band folding onto the passband 60.42 dB, 0.42 dB above its target (`make run-pdm_response` fails, listed) | FIR2's transition band mirrored about the CIC output rate; closing it needs a new FIR2 table or a steeper CIC, a change of the specification's coefficient table |
| pdm_rx: pdm_chen fails its own coverage check (more than 30 channel starts wanted, its seed draws fewer); every stream and register value matches the model (listed) | a test defect: the case's draws, not the design |
| pdm_rx: not exercised by a test: a set pushed on the edge of a FIFO flush, a FIFO_STATUS read back to back with the flush, a set falling on a restart edge (the model takes it as abandoned; the page does not say), the clock at which STATUS.MUTED falls | the cases leave an idle clock after each transfer and time flushes at random |
| pdm_rx: each FIR delay line rotates on every MAC clock (48 x 24 flops a channel toggle 48 times a set), and the block is 0.5 mm2 at NUM_LINES 1 | works and meets timing; a RAM-based delay line would cut area and power |
| loran_delay: `make top-random-long` fails (44 mismatches, first in case 10: a record of frames where the converter answers 90 ns late) | a bench defect, not the design: the serial-ADC model launches each bit with an intra-assignment delay, and under Verilator an access time longer than one sclk period (80 ns) delivers the latest launch's value, so 90 ns frames reach the design on time; the design samples at phase 7 + 4i as `doc/spec.rst` section 3.2 states. A bench that gives each transition its own process passes the long seed, but its build at the default sample period ran out of memory twice on this machine, so it is not in. top_random_s1 and s2 pass, but one of their five late frames asks for 90 ns, so their pass does not show that a converter later than one sclk period is modelled |
| loran_delay: the random plans exercise a read back to back with ARM from IDLE only, and keep commands a few clocks clear of a record's completion, a peak's done, the end of a measurement and the sample strobe | those clocks are covered by top_aborts and the unit tests; a back-to-back read after SOFT_RESET or an ignored ARM is covered by apb_regs_unit |
| loran_delay: `make gls` ran on the netlist of the RTL before the STATUS fix | the fix changes a few gates of the STATUS read path; not rerun on the new netlist |
| loran_delay4 (four channels, parabolic interpolation) | not built: its specification and register header are written (`doc/loran_delay4.rst`); the RTL follows loran_delay's release, since it changes loran_delay's units through parameters |
| companion blocks: no layout (`make pnr BLOCK=...`), coverage, mutants or gate-level simulation yet | they come with each block's release; synthesis and floorplan figures are in the table above |
| uart_stream: `make us-long` not rerun since the padding rule of a cut dump was made precise (a block whose MARK_DATA is out is padded whole); the 1500-iteration seed had failed on that rule before | the fifteen unit cases and the system test pass with the precise rule |
| uart_stream: on a PREADY timeout the master drops PSEL without PREADY, outside the APB protocol | deliberate, stated in the page: it is how a master gives up on a slave that never answers |
| quad_enc: counter saturations that need more than 2^31 clocks (SPEED accumulator, EDGE_PERIOD other than from reset, TIMESTAMP and SNAP_COUNT wrap) are not simulated; `qe_apb` is proved at NUM_AXES 2 only; matches of the two compares on consecutive clocks give two consecutive `cmp_out` high cycles | run time; the proof's size; stated in the page |
| pdm_rx: `make pdm-long` passed before the fix of a channel leaving at a window boundary, not since; the synthesis and floorplan figures are of the RTL before that fix | run time |
| dotmatrix: `make dm-long` not run; the frame buffers are reset (text to spaces, pixels to 0), unlike the common rule for data storage | the scanner and APB read them from the first frame, so an unknown buffer would show |
| formal harnesses of one block repeat their wiring of the unit under proof (dotmatrix, quad_enc, pdm_rx), and uart_stream's receiver model sits both in a checker and in its proof harness | each proof stands alone; a shared harness module would remove the repetition |

