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
| `loran_delay` | the delay meter core | `doc/spec.rst`, `doc/registers.rst`, `doc/verification.rst` | release 1.1 (below) |
| `uart_stream` | UART streamer: sends the capture record and the result to a host PC in framed packets with CRC-16, host commands, plain UART use | `doc/uart_stream.rst` | built and tested; layout, coverage and mutants not yet run |
| `pdm_rx` | PDM microphone decimation front end: CIC and FIR to 16-bit PCM at loran_delay's sample rate or near 48 kHz | `doc/pdm_rx.rst` | built and tested; layout, coverage and mutants not yet run |
| `quad_enc` | 4X quadrature encoder counter for the microphone positioning stage, up to eight axes | `doc/quad_enc.rst` | built and tested; layout, coverage and mutants not yet run |
| `dotmatrix` | dot-matrix display driver that shows the measured delay | `doc/dotmatrix.rst` | built and tested; layout, coverage and mutants not yet run |
| `loran_delay4` | four-channel variant: four serial ADCs, three correlation pairs against channel 0, sub-sample parabolic peak interpolation in lags and nanoseconds | `doc/loran_delay4.rst` | built and tested; layout, coverage and mutants not yet run |

`doc/common.rst` gives what the companion blocks share: the clock and reset rules, the APB
register conventions and the shared RTL pieces (`apb_reg_if`, `sync_fifo`, `sync_2ff`).

## Layout

| folder | contents |
|---|---|
| `rtl/` | loran_delay's modules (adc_if, trig, capbuf and corr also serve loran_delay4 through their channel and pair count parameters), `rtl.f` file list, `loran_delay_defs.vh`; the shared pieces (`sync_2ff.v`, `apb_reg_if.v`, `sync_fifo.v`, SRAM wrappers); one folder per companion block with its modules, `<block>.f` and `<block>_defs.vh` |
| `checkers/` | bound SystemVerilog checkers, `checkers.f` for loran_delay, a folder and `checkers.f` per companion block |
| `tests/` | unit benches, top-level benches, NumPy reference model and stimulus generator, SRAM macro models, gate-level bench, a folder per companion block (see `tests/README.md`) |
| `formal/` | SymbiYosys proofs and their harnesses, a folder per companion block (`formal/README.md`) |
| `flow/` | constraints, OpenROAD flow settings, power grid, SRAM macro blackboxes, `pnr_report.tcl`; a folder per companion block |
| `lint/` | Verilator waivers, each with its reason |
| `doc/` | specification pages; `pdm_rx_fir_design.py`, the NumPy design of pdm_rx's FIR tables (it prints the tables and their figures; the RTL table is written by hand) |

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

On an 8-core machine, `.ci/run` took 33 minutes (1990 s) for the whole test command, with a
mutant probe of quad_enc (three jobs) beside it for its first 20 minutes: over the half hour
aimed at. The long parts are the top-level tests' builds and runs of loran_delay and
loran_delay4, in `make test` and again in `make coverage`.

## loran_delay release 1.1

Release 1.1 of `loran_delay` is the block of `doc/spec.rst` and `doc/registers.rst` with
its sign-off runs below. Where it differs from release 1.0:
- "Armed", for the lock of THRESH, HOLDOFF, PRETRIG and WINDOW and for the readback
  refusals, is STATUS.ARMED on every clock: it ends on the clock after an ABORT write that
  meets a measurement, or a SOFT_RESET write, completes (`doc/registers.rst`, section 3).
- RESULT_VALID rises on the clock the results are published (peak's `done`), and a
  measurement whose record is already complete ends on that clock too, so no STATUS word
  pairs RESULT_VALID, or the end of a measurement, with an earlier result's flags
  (`doc/spec.rst`, section 9).
- A publish that STATUS does not show valid (met by an ABORT, ARM or soft reset taken after
  its window ended) raises no RESULT interrupt, is not unread and sets no RESULT_OVERRUN
  (`doc/registers.rst`, section 4).
- The correlator readback request is registered before it reaches the accumulator macros;
  the CORR_DATA wait states are unchanged (`doc/spec.rst`, section 7).
- The constraints give every port a latest and an earliest delay (`doc/spec.rst`, section
  13); the layout closes hold on the port paths (section 14).
- adc_if, trig, capbuf and corr carry channel and pair count parameters for loran_delay4;
  meas_ctrl and peak serve it unchanged.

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
| `make lint test elab formal coverage mutants` (`.ci/run`) | PASS on a clone of main in 1990 s: lint of all six tops; 162 tests passed, 0 failed, and the one listed known-issue test (pdm_snr_k48) failed as listed; elab of all six tops; 23 proofs; coverage as below; mutants as below |
| RTL line and branch coverage (goal 90 %) | 100 % of lines (103 / 103) and of branches (218 / 218) of loran_delay's RTL; every checker cover point hit (54 / 54) (`make coverage`) |
| mutants | 28 of 30 killed, 2 waived as equivalent (m18 and m13, their reasons in the table), 0 errors (`make mutants`) |
| formal proofs | 23 of 23 proven by k-induction: loran_delay 6, the shared FIFO 1, pdm_rx 5, dotmatrix 3, uart_stream 3, quad_enc 3, loran_delay4 2 (`make formal`, every block) |
| top_random_s1, top_random_s2 (in `make test`) | PASS, both seeds: 10 and 8 triggers, 7 and 4 measurements ended, 9 and 7 results, 1 and 0 aborts, 2 and 5 soft resets, 3 and 0 hard resets, 85 and 87 refused accesses, 8/2 and 9/7 bad ADC frames on ch0/ch1; every read, PSLVERR, `irq` level, result, record and correlation value equal to the model's |
| `make top-random-long` (outside `make test`) | PASS on the present RTL and checkers: 92 triggers, 68 measurements ended, 87 results, 15 aborts, 52 soft resets, 8 hard resets, 1021 refused accesses, 57/60 bad ADC frames on ch0/ch1; converter access times up to 90 ns, 20 frames later than one sclk period delivered as the plan asked; every read, PSLVERR, `irq` level, result, record and correlation value equal to the model's |
| `make gls` (outside `make test`: needs `make synth`, or `GLS_NETLIST=`) | PASS on the synthesized netlist of the present RTL (release 1.1): started from X with a 20-clock reset, every output known from reset clock 1 of 20, then 0 or 1 in all 2,375,856 clocks after release; top_impulse's first measurement (T 292, lag 37, peak 46972), its 293 correlation values and its 2048-pair record equal the model's; start period 1136 clocks in all 2091 periods |
| `make pnr` (outside `make test`) | met on the present RTL (release 1.1), with an earliest and a latest delay on every port: every net routed (10,826), no router DRC violation; slow corner setup +5.055 ns, hold +0.901 ns; fast corner setup +8.735 ns, hold +0.203 ns, at the 20 ns clock; at the fast corner the worst hold is +0.545 ns from an input, +0.203 ns to an output and +0.266 ns at a macro pin (`make pnr`, which ends with `make pnr-report`); 0.466 mm2 of cells and macros on a 1.2 mm square die. Hold is closed by the flow settings of `flow/config.mk` (a 0.4 ns hold margin at global-route repair only; `doc/spec.rst` section 14 gives the cause, the path breakdown and the port paths) |


## Companion blocks

Each block is its own top with its own page, tests, checkers, proofs and flow settings; all
join `make lint`, `make test`, `make elab` and `make formal`. The long runs named below
(`make us-long`, `pdm-long`, `qe-long`, `dm-long`) pass on the present RTL and checkers.
Coverage, mutants and the layout run (`make pnr BLOCK=name`) come with each block's release
and have not been run.

| block | tests (`make test`) | proofs (`make formal`) | figures |
|---|---|---|---|
| `uart_stream` | 23 unit tests against a host model (UART with a +-2 % baud knob, CTS/RTS, packet decoder with its own CRC) and an APB source model with random waits, PSLVERR and no-answer injection, among them a source-register write one clock before, on and after a request's take clock for every request source against a second source (`us_race_*`), one-clock hard resets mid-character, mid-packet, mid-command and mid-transfer and as the first reset (`us_reset1`, `us_reset1_first`), CMD_CFG.GAP written while a frame waits, below, at and above the count reached, clock by clock and at random, and a gap drop met by CMD_EN 0 or a soft reset (`us_gap_lower`, `us_gap_random`, `us_gap_held`); `us_system`: loran_delay measures an impulse pair and uart_stream dumps it, decoded and compared with the reference model (2048 of 2048 pairs, lag -41); `sync_fifo_d2`, `_d16`, `_d128` for the shared FIFO. `make us-long`: CMD_COUNT saturation and 1500 random iterations (PASS: 21 checks over 10,488,575 clocks, 104,679 checks over 15,767,192 clocks) | us_apb_master, us_tx, us_rx, sync_fifo | full dump at 3 Mbaud with CTS asserted: no idle bit time (largest start-to-start excess 0.125 clocks over 4185 gaps), `make run-us_throughput`; baud error under 1 % at 115200, 921600 and 3 Mbaud (3 Mbaud -0.10 %), `make run-us_baud`; 6943 cells, 0.121 mm2, `make synth BLOCK=uart_stream`; worst setup slack +9.43 ns at the slow corner with ideal clocks, `make floorplan BLOCK=uart_stream` |
| `pdm_rx` | 37 cases against a cycle-accurate reference model and a stereo microphone model driving after each edge with a programmable delay, stimulus from a second-order sigma-delta modulator in NumPy (`tests/pdm_rx/gen_pdm_cases.py`; NTF zeros placed for the band): bit-exact stream and FIFO at the default, the 48 kHz-class (DIV 12, R 43, D 2, 4.1667 MHz PDM clock) and the DIV 16 / R 32 / D 2 settings with one and two lines, registers, restarts and changes on the fly between the settings, reset in operation, one-clock resets after full-scale sets and at drawn phases of the chain and as the first reset, FIFO overrun and depth 32, pushes on a FIFO flush, sets on a restart or stop edge, the MUTED edge clock for clock, stuck data lines, channel enables, tones, sweep, silence, DC and overload, random settings on two seeds; SNR and filter response from the block's output and the coefficient tables (`tests/pdm_rx/pdm_measure.py`). `make pdm-long`: 300 and 200 random settings (PASS) | pdm_cadence, pdm_cadence_k48, pdm_cadence_small, pdm_cadence_l2, pdm_cadence_gen, sync_fifo | SNR (target 80 dB, 1 kHz at -6 dBFS, 20 Hz to 0.4 fs_out): 80.11 / 80.24 dB at the default (GAIN 5; the modulator alone 80.16 / 80.55), `make run-pdm_snr_default`; 83.91 / 84.31 dB at the 48 kHz class (the modulator alone 84.67 / 84.79), `make run-pdm_snr_k48_r43`; passband ripple (target +-0.5 dB) -0.419 .. +0.018 dB (default) and -0.438 .. +0.072 dB (48 kHz class); at the 48 kHz class 60.23 dB from 0.6 fs_out up to the PDM Nyquist frequency, FIR images included (target 60), and 60.62 dB for the worst band folding onto the passband (target 60); 18.03 dB folding at the default (a figure), all `make run-pdm_response`; 32,779 cells, 0.526 mm2 at NUM_LINES 1, `make synth BLOCK=pdm_rx`; worst setup slack +9.00 ns at the slow corner with ideal clocks, `make floorplan BLOCK=pdm_rx` |
| `quad_enc` | 16 cases against a cycle-accurate reference model and an encoder model counting from the ideal motion: motion profiles, filter widths, count rate, events, the wrap flags count by count at both linear limits and the modulo range ends, index, compare, stall and snapshot, one-clock resets while counting and on every edge of a pending snapshot and compare and as the first reset, two random seeds and a third with values near the position limits, NUM_AXES 1 and 8. `make qe-long`: 3 M random operations, the filter at N = 255, PRESCALE = 65535 | qe_count, qe_cmp, qe_apb | count rate without loss at the shortest filter: 50 M counts/s from inputs synchronous to the clock, 25 M counts/s (edges 40 ns apart) from asynchronous pins, `make run-qe_rate`; filter pass and reject widths equal the specification's formulas for nine settings, `make run-qe_filter`; 17,032 cells, 0.249 mm2, `make synth BLOCK=quad_enc`; worst setup slack +9.43 ns at the slow corner with ideal clocks, `make floorplan BLOCK=quad_enc` |
| `dotmatrix` | 24 cases against a cycle-accurate reference model and a board model that rebuilds each frame from the pins: every formatting mode over every lag -146..+146 against an independent formatter (`tests/dotmatrix/gen_fmt_cases.py`), speeds of sound, flags, font, scrolling, pixel mode, brightness, timing, underrun, reset, one-clock resets while scanning, scrolling, formatting and with swaps pending and as the first reset, two random seeds, COLS 8, 50 and 256. `make dm-long`: 200,000 random operations (PASS: 10,760,058 clocks, 170,868 APB transfers, 1119 frames) | dm_scan_rows, dm_scan_latch, dm_buffers | refresh at the defaults 1000.96 frames/s (target at least 100), `make run-dm_basic`; 65 brightness levels (target at least 64), `make run-dm_bright`; 15,751 cells, 0.235 mm2, `make synth BLOCK=dotmatrix`; worst setup slack +10.58 ns at the slow corner with ideal clocks, `make floorplan BLOCK=dotmatrix` |
| `loran_delay4` | 15 top-level tests against a NumPy reference model written from the specification (`tests/loran_delay4/ld4_model.py`) with four serial-ADC models: impulses with integer delays of both signs and different delays per pair, fractional delays made by band-limited interpolation, delays of -146 and +146, clipping, silence and a tone by software trigger, hard and soft resets mid-frame, aborts on every clock around the trigger, the last sweep and the interpolation, every PSLVERR rule, a locked-register write back to back with ARM, ABORT and SOFT_RESET, STATUS polled back to back across publishes and measurement ends, ABORTs meeting the publish, one-clock hard resets in the sweeps, around the interpolation and the publish, in a readback wait state and as the first reset, each with every pin and register checked against its reset value, and a statistics run of noisy impulses (24 pairs at SAMPLE_DIV 768); 9 unit tests: `ld4_interp` against the model (every degenerate case, both roundings' ties, abort and soft reset on every clock of a run, 20000 random runs, NS_PER_SAMPLE 22720 and 15360), `ld4_regs`, and adc_if, trig, capbuf and corr at four channels and three pairs | ld4_corr_sweep, ld4_interp_div | first write-back 7 clocks after the sample strobe (target under 16) for all three pairs, 293 consecutive write-backs in every sweep, results published 71 clocks after the last write-back (target at most 80), `make run-ld4_top_impulse`; start period 1136 clocks in all 4313 periods across resets (target exactly 1136), `make run-ld4_top_resets`; integer lag equal to the model's in 24 of 24 pairs (target 95 %), interpolated lag and correlation values bit for bit in every case, all `ld4_top_*` tests; interpolated-lag error against the true fractional delay RMS 0.035 / worst 0.064 samples for clean impulses (`make run-ld4_top_frac`), RMS 0.087 / worst 0.205 samples for noisy ones (`make run-ld4_top_stats`), figures; divider exactly 17 clocks a pair, `make formal-ld4_interp_div`; 20,047 cells, 0.317 mm2 of cells and 0.601 mm2 of seven SRAM macros, `make synth BLOCK=loran_delay4`; worst setup slack +9.43 ns at the slow corner with ideal clocks at the floorplan stage |


## Known issues

| item | reason |
|---|---|
| pdm_rx: at DIV 16 / R 32 / D 2 (48.828 kHz, a legal, tested setting that no longer carries the 48 kHz-class targets) the SNR is 77.14 / 78.06 dB (`make run-pdm_snr_k48` checks 80 dB and fails; listed in `KNOWN_FAIL`) | the second-order 1-bit stimulus modulator alone gives 77.13 / 78.12 dB at 3.125 MHz over that band; the 48 kHz-class setting runs the PDM clock at 4.1667 MHz, where the targets are met |
| pdm_rx: the targets are met with thin margins: default-setting SNR by 0.11 dB on one channel (80.11 dB, at GAIN 5, the page's setting for it; 79.85 dB at the reset GAIN 4), attenuation from 0.6 fs_out at the 48 kHz class by 0.23 dB (60.23 dB at 1.52 fs_out) | the SNR is the second-order modulator's (80.16 dB alone); the attenuation near 1.6 fs_out, and the CIC folding onto the passband edge, are bounded by an order-5 CIC at about 60.7 dB for any FIR table within the ripple budget (`doc/pdm_rx.rst` section 5.1); more margin needs an order-6 CIC |
| pdm_rx: each FIR delay line rotates on every MAC clock (56 x 24 flops a channel toggle 56 times a set), and the block is 0.526 mm2 at NUM_LINES 1 | works and meets timing; a RAM-based delay line would cut area and power |
| loran_delay: the random plans exercise a read back to back with ARM from IDLE only, and keep commands a few clocks clear of a record's completion, a peak's done, the end of a measurement and the sample strobe | those clocks are covered by top_aborts and the unit tests; a back-to-back read after SOFT_RESET or an ignored ARM is covered by apb_regs_unit |
| loran_delay4: each top-level test takes 55 to 100 s on a quiet machine and `ld4_top_stats` about 230 s (the specification's budget: about 60 s each, 3 minutes together) | a measurement needs a full 2048-sample record, about 43 s at SAMPLE_DIV 1136 with every checker bound; the bound checkers take about 70 % of the simulation time |
| loran_delay4: not exercised at the top: an ABORT racing the completion of the record (every abort round ends before its record completes), a soft reset inside the last sweep or on the publish clock, AUTO_REARM, a result read on its publish clock; the middle of the interpolation run is aborted on every sixth clock only | the unit tests of `ld4_interp` (abort and soft reset on every clock of a run) and `ld4_regs` (AUTO_REARM, the read on the publish clock) cover them at unit level |
| loran_delay and loran_delay4: a publish met by an ABORT taken on the clock after `win_done` (`ready`) still loads the result registers; STATUS shows RESULT_VALID 0, and the publish raises no RESULT interrupt and counts for no overrun | the abort pulse reaches peak (ld4_interp) on the publish clock, too late to stop it; the pages state it (`doc/registers.rst` section 4, `doc/loran_delay4.rst` 8.5) |
| loran_delay: the meas_ctrl proof assumes that `win_done` never falls on the clock of a tagged sample; the apb_regs proof takes `armed` as a free input, so the start of "armed" after an ARM write is checked by the bound checker only | corr gives `win_done` 300 clocks after a strobe; the trigger-clock case is meas_ctrl_trig_clock's, at unit level |
| loran_delay4: an ARM taken after `ready` and a soft reset near the publish are run at unit level only (ld4_regs_unit); the top-level model counts samples, not clocks, so a register visit of the plans (up to 64 clocks) is not checked against the next strobe | the plans arm only before the strobe and keep soft resets out of the sweep |
| uart_stream: the source race is run for a host DUMP at DIV 256 (not PING or an unknown opcode, which fetch nothing) and for an event level only when taken after a soft-reset drop; a CTRL.DUMP or CTRL.RESULT request cannot meet it, so us_race_ctrl runs the nearest clocks | the page gives no clock for BUSY falling after a normal packet; a register request's own write holds the slave port on its take clock |
| loran_delay and loran_delay4: the reference models take a hard reset only at a phase where no sample is in flight (loran_delay: not at phases 63..83 nor from phase 363 to 385 of a window's last sweep; loran_delay4: not at phases 62..455), so the one-clock-reset plans name such an edge from the neighbouring sample period (a phase past SAMPLE_DIV, or a negative one), and the models' time-order check of the plan does not cover those operations | a hard reset discards all state, so the expected values do not depend on it; the benches count the edges with `rst_n` low and check that each reset is the one the plan asked for |
| one-clock resets that meet an APB transfer are run for loran_delay (readback wait states, an ARM and a BUF_INDEX write on their completing edges) and loran_delay4 (readback wait states) only; the pages do not state the outcome of a transfer that a reset cuts | APB resets master and slave together (PRESETn), as the benches do; the other benches reset between transfers |
| loran_delay and loran_delay4: of six reset faults planted by hand in copies of the RTL (a pipeline flop left without its reset), the one-clock-reset tests catch four at loran_delay's top (capbuf's read valid, peak's sweep end, corr's window done, meas_ctrl's publish) and miss two: meas_ctrl's `meas_done` flop (the reset must fall on the clock that takes the end of a measurement whose record is complete) and trig's first valid stage (the reset must fall on the sample strobe's edge); ld4_top_reset_publish misses peak's sweep end (no reset falls on that clock); the plans draw none of those clocks | the reset-value checks of the benches and checkers cover the registers software sees; these two flops are internal pulses one clock long |
| quad_enc: `qe_axis_chk`'s a_step_after_tick, a_match0_cause and a_match1_cause skip a step or match on the clock after a reset edge instead of failing it, and no reset-value check covers that clock | the other blocks' event rules require the clocks since the reset in the consequent; these keep the antecedent guard |
| uart_stream: us_apb_master keeps its own TIMEOUT and PPROT flops (19), loaded from the request's copy at each accept | the copy alone would do; the master's proof reads its own timeout register |
| loran_delay4: `ld4_interp` holds 264 bits of input copies and 207 of per-pair staging (about 500 of its 1045 flops) | reading `peak`'s held results directly would save about 270 flops, at the cost of the unit's input contract |
| companion blocks: no finished layout (`make pnr BLOCK=...`), coverage, mutants or gate-level simulation yet | they come with each block's release; synthesis and floorplan figures are in the table above |
| quad_enc: the layout does not route clean; two attempts, both stopped in detailed routing: the flow settings of `flow/quad_enc/config.mk` (760 um die, PLACE_DENSITY 0.60): 20,684 then 12,100 violations after two iterations; a 900 um die at PLACE_DENSITY 0.45 (not committed): 19,220, 10,791, 10,220 after three (best figure). Nearly all are Metal2 shorts and spacing, global routing shows no overflow (34 % of Metal2 and Metal3), and the count does not follow the density | cause not found; loran_delay's layout, with the same power grid and platform, routes with no violation |
| benches: the top-level benches of loran_delay and loran_delay4, and several unit benches, each carry their own APB master tasks and cycle watchdog; the SRAM wrappers and macro models repeat one form per macro | a shared bench include would remove the repetition; the wrappers follow one per macro shape, as the RAM plan names them |
| uart_stream: on a PREADY timeout the master drops PSEL without PREADY, outside the APB protocol | deliberate, stated in the page: it is how a master gives up on a slave that never answers |
| quad_enc: counter saturations that need more than 2^31 clocks (SPEED accumulator, EDGE_PERIOD other than from reset, TIMESTAMP and SNAP_COUNT wrap) are not simulated; `qe_apb` is proved at NUM_AXES 2 only; matches of the two compares on consecutive clocks give two consecutive `cmp_out` high cycles | run time; the proof's size; stated in the page |
| dotmatrix: the frame buffers are reset (text to spaces, pixels to 0), unlike the common rule for data storage | the scanner and APB read them from the first frame, so an unknown buffer would show |
| quad_enc: an AX_CTRL write that changes QUAL_EN or QUAD while the filtered Z is high can make an index event with no motion (IDX_SEEN, the INDEX cause, INDEX_POS and INDEX_DELTA captured, POS reset in an index-reset mode) | `doc/quad_enc.rst` section 4.5 forms the qualified index Q from the present settings and takes an event on Q rising, and the block and the reference model follow it; keeping the previous filtered Z, A and B instead of the previous Q would remove it (page, model and RTL together); until then the settings are to be changed with ENABLE 0 |
| quad_enc: the first SPEED after a SPEED_PERIOD write sums the steps from the previous speed tick to the new one, a span other than the new period | the page defines SPEED over the span between speed ticks (`doc/quad_enc.rst` section 4.7) |
| quad_enc: the random plans write STALL_TIMEOUT up to 400, FILTER_LEN up to 6 and PRESCALE up to 7 only; larger live changes of these, and of SPEED_PERIOD, CPR and the compares, were run by a probe outside the suite, not by a test | the probe passed on the present RTL |
| quad_enc: the wrap flags' clock-by-clock `irq` timing is run at FILTER_LEN 1, PRESCALE 0 only (`qe_wrap_edges`); no test puts a wrapping step in the cycle of CLEAR and LOAD together, of a first-index-only reset or of a qualified index, and `qe_wrap_edges` checks a replaced step's DIR but not its SPEED, EDGE_PERIOD, index distance or stall timer | the other settings and the replaced step's other counts are run by the random cases and the checkers, not by a directed test |
| quad_enc: `qe_random_edges` fails under 20 wraps of each kind counted in the model, not in wraps read back or seen on `irq`; `qe_random_s1`, `qe_random_s2` and `make qe-long` never reach a linear wrap | the faults planted near the limits were caught by its PRDATA and `irq` compares; the other random cases keep their stimulus |
| quad_enc: `qe_count`'s depth-4 base case does not reach a wrap from reset, so a one-line fault of the wrap flags fails its induction step (undecided, so `make formal-qe_count` fails) rather than with a trace from reset; `qe_cmp` takes the index-reset decision from the position unit's own wire, where `qe_count` forms it from the page | the depth keeps the proof at about 1 s; a 12-deep bounded check outside the suite gave traces from reset for the two limit faults |
| loran_delay and loran_delay4: a step of LEVEL or more in a channel's background that then stays LEVEL - HYST or more from the frozen baseline holds that channel's detector active, so the channel cannot fire; the measurement waits in WAIT_TRIG until SW_TRIG, ABORT or a reset (a steady channel offset of about 40 LSB from reset at THRESH 32 does it) | the baseline freezes while a detector is active so that an impulse does not pull it (`doc/spec.rst` section 5.1); a release after a fixed number of active samples would need a page rule |
| loran_delay: meas_ctrl compares its sample count with the live PRETRIG and HOLDOFF, capbuf with its own copy of PRETRIG taken at `arm` | they agree because both registers are locked from the ARM write to IDLE; a random probe of 200,000 transfers outside the suite found no change of either while armed |
| uart_stream: a receiver restart (an accepted LINE_CFG or BAUD_DIV write, or SOFT_RESET) during a break gives a second break entry when the line is still low, and with CMD_EN 1 a second CMD_COUNT.BAD | the restart sends the receiver to hunt, where `doc/uart_stream.rst` section 5.2 has it wait for a high line only after a break entry; the page does not state the case |
| uart_stream: no checker asserts the baud accumulator's bound (below BAUD_DIV) or its restart on a BAUD_DIV write, and `us_baud` does not check the restart (us_line does); `us_cmd_chk`'s cover of a COUNT_CLEAR on the clock of a command's count is hit by no test | found reading the tests; the cover's rule is asserted on every clock |
| uart_stream: the page does not say whether a gap-limit drop on tick T is counted when the parser is held (CMD_EN 0, or a soft reset acting) from T + 1, or by a soft reset acting on T; the block counts nothing then, and `us_gap_held` checks on those clocks only that CMD_COUNT.BAD, IRQ_STATUS.CMD_BAD and `irq` agree | `doc/uart_stream.rst` section 8.1 says a held parser counts nothing and shows a drop from T + 2, without naming the clock that decides |
| tests: a run started by hand with Verilator's error limit raised (`+verilator+error+limit+N`) goes on after a failed assertion, and the test rule then reads its PASS line | the make rules run with the default limit, where the first failed assertion stops the simulation with a non-zero exit |
| pdm_rx: no test writes SETTLE while a mute count runs or on the clocks around a restart edge or a channel's start boundary, lowers FIFO_CTRL.THRESH below a standing level, or writes FILTER on the clocks around a frame edge | a probe of those writes against the reference model, outside the suite, passed on the present RTL |
| formal harnesses of one block repeat their wiring of the unit under proof (dotmatrix, quad_enc, pdm_rx), and uart_stream's receiver model sits both in a checker and in its proof harness | each proof stands alone; a shared harness module would remove the repetition |

