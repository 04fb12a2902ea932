=================
Verification plan
=================

Every test is self-checking, runs on a fixed seed, from random initial state
(``--x-initial unique``, ``+verilator+rand+reset+2``), with the bound checkers and their
assertions on, and a cycle watchdog that fails the test when it does not finish. Expected
values come from models written from this specification (``tests/model`` and the models in
the unit benches), never from the RTL. ``make test`` builds and runs all of them and closes
with ``N passed, N failed``.

1. Unit tests
=============

==================  ==========================================================================
test                checks
==================  ==========================================================================
adc_if_basic        random codes on both channels against a behavioural serial-ADC model;
                    first start on edge 0 after reset release; start period exactly 1136
                    clocks and 4 clocks high; sclk divide-by-4 and its phase; strobe phase;
                    code-to-sample conversion; one strobe per period
adc_if_errors       nonzero leading bits on either channel (repeat and ``err``); soft reset
                    inside and outside the frame window; hard reset in mid-frame; period and
                    phase unchanged across soft reset (zero jitter), restart after hard reset
adc_if_lead2,       LEAD_BITS = 2 and 7 builds: frame length, strobe phase, samples
adc_if_lead7
corr_random         random samples, random W, several windows: all 293 values bit for bit
                    against a model; sweep latency and 293 consecutive write-backs measured
                    and printed
corr_corners        W = 1, W = 1024, all inputs -128 (R = +2^24), a window started on the
                    first primed sample, abort in mid-window, soft reset and re-priming
peak_directed       equal values at different ``|k|`` (smaller ``|k|`` wins), +k against -k (-k
                    wins), peaks at -146 and +146 (OUT_OF_RANGE), neighbours at the ends
peak_random         random sweeps against a model, including many equal values
trig_unit           baseline and detector bit for bit against a model; hysteresis; crossing,
                    not level; once per arm; first-channel mask including both; channel
                    enables; software trigger; fixed latency; ``trig_out``
capbuf_unit         record contents against a model for random PRETRIG and trigger times,
                    PRETRIG 0 and 2047, wrap of the write pointer; no overrun; readback;
                    abort and soft reset leave no record
meas_ctrl_unit      every transition of the state table; HOLDOFF, PRETRIG and priming
                    conditions in each order; ARM while armed; ABORT; soft reset; auto re-arm
                    with ``result_valid`` kept; ``result_valid`` 2 clocks after ``win_done``
                    and the end of ACQUIRE with the record done before, on, one and four
                    clocks after the window, every command on the ``win_done`` clock and the
                    clock after
meas_ctrl_trig\_    a ``win_done`` or a ``rec_done`` on the trigger clock, the other a few
clock               clocks later: the measurement ends
meas_ctrl_holdoff   HOLDOFF = 65535: trigger enabled after exactly 65535 samples, and the
                    count saturated at 65535 while the history is not primed; two counts of
                    26 M clocks at the 400-clock spacing (the slowest unit test)
sync_2ff_unit       synchronizer latency of exactly two clocks across hard resets, input
                    changing at random points of the clock period; output 0 during reset
                    and for the two clocks after its release
apb_regs_unit       reset values; RW and W1C with PSTRB per lane; every PSLVERR rule of the
                    register map; wait states of BUF_DATA and CORR_DATA within the bound;
                    interrupt causes, enables and ``irq``; result overrun; STATUS read back
                    to back with an accepted ARM (held result, TRIGGERED, record ready), an
                    ARM ignored in each armed state and a SOFT_RESET; BUF_DATA and
                    CORR_DATA back to back with either (refused), RESULT_LAG and TRIG_TIME
                    back to back with SOFT_RESET (the values before it); a locked-register
                    write back to back with SOFT_RESET (each state), an ABORT that meets a
                    measurement (accepted) and ARM (refused); a publish shown valid or met
                    by an ABORT, ARM or soft reset: RESULT cause, unread, overrun; APB
                    protocol checker bound
==================  ==========================================================================

2. Top-level tests
==================

The top-level bench plays NumPy-generated 12-bit waveforms (``tests/cases``, made by the
committed generator) through a behavioural serial-ADC model on each port, drives and
monitors APB with a protocol checker, and compares against the NumPy reference model
(``tests/model``): trigger sample, all 293 correlation values read back over APB bit for bit,
the argmax with the tie rules, and the record contents.

==================  ==========================================================================
test                checks
==================  ==========================================================================
top_impulse         impulse pairs with known integer delays of both signs plus noise: T,
                    293 values, lag, peak neighbours and record against the model; sweep
                    latency and consecutive updates measured at the top
top_corners         delay exactly -146 and +146 (OUT_OF_RANGE); an impulse on the pretrigger
                    boundary; both channels clipped at full scale; a known-frequency tone
                    captured by software trigger with an FFT bin check on the record
top_resets          hard reset and soft reset in mid-frame; re-arm; start period exactly
                    1136 clocks with zero jitter across all three; measurement after each
top_reset1_acquire  one-clock hard resets (``rst_n`` low at one edge) in ACQUIRE, on clocks
                    drawn from the seed: mid-frame, on the sample strobe, mid-sweep, in the
                    last sweep while the peak runs; after each, every register (read before
                    sample 0) and output pin at its reset value, then a measurement against
                    the model
top_reset1_publish  the same with the reset edge on the clock that raises ``win_done``, the
                    ``win_done`` clock, the clock between and the publish clock
top_reset1_end      the same on the clock after a publish, and on the publish clock of a
                    measurement whose record is complete (it ends on that clock)
top_reset1_regs     one-clock hard resets with a result, a record, IRQ_STATUS, ``irq`` and
                    sticky errors held and every register away from its reset value, meeting
                    a BUF_DATA and a CORR_DATA readback in their wait states and an ARM write
                    on its completing edge; reset values and a measurement after each
top_reset1_writes   the same, meeting a BUF_INDEX write on its completing edge, one clock
                    after an IRQ_ENABLE write, and with the bus idle
top_reset1_first    the first reset out of the random initial state lasting one clock: reset
                    values, then a measurement against the model
top_stats           fixed-seed run of 40 noisy impulse pairs: share of cases whose lag
                    equals the model's (target at least 95 %), every miss printed; built
                    at SAMPLE_DIV = 768, the shortest legal period, to fit its 40
                    measurements (the sample stream the lags come from is the same)
top_regs            every PSLVERR rule of the register map through the top level
top_softreset_b2b   ARM from reset, ten idle clocks, SOFT_RESET, then THRESH, HOLDOFF,
                    PRETRIG and WINDOW writes back to back with it: accepted, read back
top_result_publish  STATUS polled back to back from an even and an odd clock across a
                    publish at lag +146 and one at lag 0: no word shows RESULT_VALID with
                    the other result's OUT_OF_RANGE; RESULT_LAG read right after is new
top_end_publish,    records that complete before the window, STATUS polled across the end
top_end_rearm       (to IDLE; under AUTO_REARM with the previous result's opposite flag
                    held): the first word that shows the end shows the new result
top_publish_met     ABORT writes completing on the ``win_done`` clock and the clock after,
                    a SOFT_RESET whose pulse meets the publish, the previous result unread
                    and read: no RESULT cause, no overrun from the publish they meet
abort_race          ABORT completing on each clock around a software trigger's tagged sample
                    (trigger stopped or tagged, never a result or record); a record that
                    completes before its window (PRETRIG 1500, W 600): record, 293 values
                    and peak against a bench model
top_aborts          ABORT completing on each phase around the trigger sample and around the
                    end of the last sweep: no result, no record, no RESULT or RECORD
                    interrupt, readback refused, earlier results kept; a normal measurement
                    after each group is right against the model
top_random_s1,      constrained-random plans on fixed seeds, drawn by the stimulus generator
top_random_s2       with the reference model run along them: legal and illegal writes to
                    THRESH, HOLDOFF, PRETRIG and WINDOW with random byte strobes, idle and
                    armed (refused, value kept); ARM, ABORT, SOFT_RESET and SW_TRIG landing
                    in every measurement state, auto re-arm on and off; BUF_DATA and
                    CORR_DATA read back to back with ARM, while armed (refused) and between
                    measurements (right data); nonzero leading bits, sdata stuck high and
                    low for whole frames, a converter answering inside and past the 60 ns
                    sampling budget and later than one sclk period (90 ns; the frames
                    delivered that late counted as a MEASURE line); hard and soft resets
                    mid-frame, mid-sweep and in the
                    idle clocks; impulse pairs with random delays over -146..+146, noise
                    and amplitude. Every register read, PSLVERR, ``irq`` level, result,
                    record and correlation value against the model; counts of triggers,
                    measurements, results and bad frames against the model's tally,
                    printed as MEASURE lines with refusals and resets. Built at
                    SAMPLE_DIV = 768 like top_stats. ``make top-random-long`` runs a third,
                    longer seed (top_random_long) outside ``make test``
==================  ==========================================================================

3. Checkers (bound, concurrent SVA)
===================================

==================  ==========================================================================
checker             properties
==================  ==========================================================================
adc_if_chk          start period exactly SAMPLE_DIV, start high 4 clocks; sclk period 4; one
                    strobe per period at SAMPLE_PHASE; frame length LEAD_BITS + 12 bits;
                    samples 0 in the clock after a hard reset edge
trig_chk            at most one trigger per arm; trigger only when enabled; fixed latency
capbuf_chk          no write at the record start once triggered (no pointer overrun); exactly
                    2048 - PRETRIG post-trigger writes; no read while capturing
corr_chk            each lag written exactly once per sample in a window, in order, on
                    consecutive clocks; first write-back under 16 clocks after the strobe;
                    never a read and a write to the same bank on one clock; no accumulator
                    overflow
peak_chk            results stable except on ``done``; lag within -146..+146; OOR iff lag is
                    at an end; results 0 and no ``done`` in the clock after a hard reset edge
meas_ctrl_chk       legal states and transitions only; trigger enable only in WAIT_TRIG;
                    samples-since-ARM count saturating at 65535; ``result_valid`` rises
                    exactly 2 clocks after a ``win_done`` in ACQUIRE not met by a command;
                    ACQUIRE ends, with ``meas_done``, on the clock after window (from the
                    clock after ``win_done``) and record are both done
apb_regs_rules_chk  every refusal rule, "armed" as STATUS.ARMED; IRQ_STATUS.RESULT, the
                    unread state and RESULT_OVERRUN against a model of the register map;
                    a register changes only after a write to it, and holds its reset value
                    in the clock after a hard reset edge
loran_delay_chk     (cross-unit) RESULT_VALID rises on ``pk_done``; a measurement ended by
                    its window ends no earlier than ``pk_done``, with RESULT_VALID
apb_slave_chk       APB4 handshake: PREADY and PSLVERR only meaningful in the access phase,
                    address and controls stable while waiting, bounded wait states, PSLVERR
                    only with PREADY
==================  ==========================================================================

A comparison with an earlier clock (``$stable``, ``$past``, ``$changed``, ``$rose``,
``$fell``) never reads a clock before the last reset edge. A rule that holds a value between
events counts only when ``rst_n`` was high at the earlier clock, so a reset of one clock is
not taken for a change; the clock after the reset edge is checked against the reset values
instead. A rule whose event must follow an earlier one N clocks back (a ``done`` after the
last lag, a trigger after its sample) also requires N clocks since the reset edge, so an
event that the reset should have cleared fails.

4. Formal proofs
================

``make formal`` proves, with SymbiYosys (k-induction, smtbmc with yices), the properties the
requirements name; ``formal/README.md`` gives each harness, its environment and depth. The
same properties are concurrent SVA in the bound checkers, run in every simulation.

==========  ===================================================================
proof       properties
==========  ===================================================================
adc_if      start period exactly SAMPLE_DIV and 4 clocks high; sclk; one strobe a
            period at SAMPLE_PHASE; LEAD_BITS + 12 bits taken a frame
capbuf      no write at the record start after the trigger (no pointer overrun);
            exactly 2048 - PRETRIG post-trigger writes
trig        at most one trigger per arm; none without ``trig_enable``
corr        every lag written back exactly once per sample in a window, in order;
            never a read and a write on one bank
apb_regs    APB handshake: PSLVERR only with PREADY in the access phase, at most 3
            wait states, PRDATA 0 on errors, refused writes have no effect; a
            WINDOW write back to back with SOFT_RESET taken; result events only
            with RESULT_VALID shown
meas_ctrl   samples-since-ARM count saturating at 65535 (never wraps); trigger
            enabled exactly when HOLDOFF, PRETRIG and priming are met;
            ``result_valid`` on the publish clock; the end of ACQUIRE
==========  ===================================================================

5. Coverage
===========

``make coverage`` builds every test with Verilator's line and branch instrumentation and the
checkers' cover properties, runs them, merges the data with ``verilator_coverage`` and counts
the points per RTL source line (each unit once, whatever its instances). It fails under 90 %
of the lines or of the branches of ``rtl/``, on any cover property never hit and not waived in
``tests/coverage_waivers.txt`` (each waiver with its reason), or on any failing test.
``top_stats`` is left out of the coverage run (it is the slowest test and adds no point);
the summary says so.

6. Mutants
==========

``make mutants`` plants 30 deliberate one-line faults, each in a copy of the tree, never in
``rtl/``: lines drawn once with ``shuf`` (seed and command in ``tests/mutants/README.md``)
across the units, 15 in control logic and 15 in the datapath, with old text, new text and
the test that must kill each in ``tests/mutants/mutants.tsv``. A mutant is killed only when
its test runs to a failure (a FAIL line, an assertion error or the cycle watchdog); a build
failure or a wall-clock time-out is an error. Two survivors (m18, m13) are waived as
equivalent, each with its reason in the table.

7. Measured targets
===================

The targets are the requirements' figures; the README lists the measured figure next to each.

- **Start period** exactly 1136 clocks, zero jitter across reset and re-arm: measured by
  ``make test`` in adc_if_basic, adc_if_errors and top_resets.
- **Sweep**: 293 consecutive lag updates a sweep, latency under 16 clocks: measured by
  ``make test`` in corr_random, corr_corners and top_impulse.
- **Lag agreement**: the reported lag equals the model's in at least 95 % of the fixed-seed
  noisy impulse pairs, misses printed: measured by ``make test`` in top_stats.
- **Correlation values** bit for bit on every case: checked by ``make test`` in corr_random,
  corr_corners, top_impulse, top_corners and top_stats.

8. Gate-level simulation
========================

``make gls`` runs the netlist that ``make synth`` writes (``GLS_NETLIST`` names another) in
Icarus Verilog with the IHP SG13G2 standard-cell models (no timing) and the SRAM macro models
of ``tests/models``, with the lean bench ``tests/gls/tb_gls.v``. It is outside the per-landing
checks, since it needs the flow's synthesis; its simulation takes 10 to 14 CPU-minutes.

- **From X**: nothing in the netlist or the macro models has an initial value; reset is held
  for 20 clocks; from the first clock after its release every output (sclk, both start
  lines, PRDATA, PREADY, PSLVERR, irq, trig_out) must be 0 or 1 in every cycle to the end of
  the run. The first X or Z fails the run with its time and signal.
- **One measurement**: the first measurement of ``top_impulse`` (delay 37, WINDOW 1024),
  from the same case files and the reference model's expected-value file as the Verilator
  bench: configuration read back, SAMPLE_COUNT and STATUS at ARM, lag, peak value and its
  neighbours, STATUS, TRIG_TIME, ``trig_out``, interrupts, all 293 correlation values and the
  2048-pair record over APB; every start period exactly 1136 clocks, sclk and start phases.
