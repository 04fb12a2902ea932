# Formal proofs

`make formal` runs every proof below with SymbiYosys, each in `build/formal/<name>/`, and
ends with `formal: N proven, M failed`; `make formal-<name>` runs one. Only a closed proof
counts: a failed, unknown, erroring or timed-out (300 s) proof fails the target.

Each proof is a harness `<name>_formal.sv` around the unit, read by Yosys with `read_slang`.
Properties are immediate assertions written from the specification against models and
counters in the harness; the environment is constrained by assumptions taken from the
specification only. Assertions named `l_*` are induction lemmas (the unit's state against
the harness model); they are proven like the others. `stubs/` holds formal models of the
SRAM macros, same name and ports, returning free data on every read and asserting that no
access mixes a read and a write, that A_DLY is high and that BIST is off.

| proof | unit | properties | environment | engine, depth | result |
|---|---|---|---|---|---|
| adc_if | adc_if, sync_2ff | start rises every SAMPLE_DIV clocks and is high 4; sclk half period 2 and its phase; one strobe a period, SAMPLE_PHASE after the start; bits taken at phases 9 + 4i, LEAD_BITS + 12 a frame; each sample equals the code sampled at the pins (or the repeat and error bit of a bad frame) | all inputs free, hard reset at any time | smtbmc yices, k-induction, depth 50 | proven at SAMPLE_DIV 1136, LEAD_BITS 4 (about 20 s) |
| capbuf | capbuf, sram_1p_1024x16 | every write at the modelled pointer; none at the record start after the trigger sample (no overrun); exactly 2048 - PRETRIG writes from the trigger on, then capture stops, `rec_done`, `rec_valid`; record index i reads start + i | PRETRIG stable while capturing; ARM only while not capturing | smtbmc yices, k-induction, depth 4 | proven (about 3 s) |
| trig | trig | at most one trigger per ARM (or soft reset); none for a sample that entered without `trig_enable`; every trigger has a cause on an enabled channel or the software request | samples at least 400 clocks apart; all else free | smtbmc yices, k-induction, depth 6 | proven (about 2 s) |
| corr | corr, SRAM wrappers | in a window, each sample's sweep writes back lags 0..292 once each, in order, on consecutive clocks, the first under 16 clocks after the strobe, all before the next sample; `busy`, `win_done`, `primed` and the peak stream as modelled; lag kk written at kk / 2 of its parity bank; never two accesses to one bank on a clock | samples at least 400 clocks apart; WINDOW 1..1024; readback only while not busy | smtbmc yices, k-induction, depth 4 | proven (about 2 s) |
| apb_regs | apb_regs | PSLVERR only with PREADY in an access phase; PREADY low only in an access; at most 3 wait states; PRDATA 0 on an error or a write; unmapped or unaligned addresses and WINDOW writes while armed or out of range are refused; a WINDOW write back to back with a SOFT_RESET write is taken; a configuration register changes and a command issues only after an accepted write to it; IRQ_STATUS.RESULT, the unread state and RESULT_OVERRUN follow a publish only when STATUS shows RESULT_VALID on its clock | APB4 master rules (setup then access, stable while waiting); readback answered once, 1 to 3 clocks after the request; meas_ctrl's contract: its soft-reset pulse and IDLE on the clock after a soft-reset command, `result_valid` 0 after an ARM, ABORT or soft reset it takes | smtbmc yices, k-induction, depth 4 | proven |
| meas_ctrl | meas_ctrl | while ARMED the samples-since-ARM count equals the specification's, saturating at 65535 (a count at 65535 stays there); ARMED moves to WAIT_TRIG only once HOLDOFF, PRETRIG and priming are met, and on the next clock once they are unless ABORT or SOFT_RESET acts; `result_valid` rises exactly two clocks after a win_done in ACQUIRE with no soft reset, ABORT or ARM taken on those clocks; ACQUIRE ends, with `meas_done`, exactly on the clock after the window (counted from the clock after its win_done) and the record are both done | all inputs free but one: win_done never on the clock of a tagged sample (corr gives it 300 clocks after a strobe; the trigger-clock case is meas_ctrl_trig_clock's), hard reset at any time | smtbmc yices, k-induction, depth 4 | proven |
| sync_fifo | sync_fifo (shared) | level against a counting model, empty and full flags, pointer distance, a push into a full FIFO dropped, a pop of an empty one ignored, flush, word order | push, pop and clear free | smtbmc yices, k-induction, depth 4 | proven (about 2 s) |
| pdm_cadence, pdm_cadence_k48, pdm_cadence_small, pdm_cadence_l2 | pdm_rx timing unit and frame sequencer | `m_pdm_clk` high exactly in phases 0 .. DIV/2 - 1; requests served at period boundaries; one `m_valid` per output period, exactly R x DIV x D clocks apart, none while stopped (doc/pdm_rx.rst section 11.3) | DIV and R fixed per proof (16/71, 16/32, 8/32, 16/32 with two lines), all else free | smtbmc yices, k-induction, depth 4 | proven (1 to 2 s each) |
| pdm_cadence_gen | pdm_rx timing unit and frame sequencer | the same model for every legal DIV, R and D | all settings free | smtbmc yices, k-induction | proven (about 100 s) |
| dm_scan_rows | dotmatrix scanner | one row line at a time; OE only with a row line; the latch only with rows dark and OE high; no direct row-to-row change; DEAD dark cycles before a row lights; pins equal the slot state two clocks earlier | COLS 8, dm_scan alone, every input free within the register rules, reset at any time | smtbmc yices, k-induction | proven (about 2 s) |
| dm_scan_latch | dotmatrix scanner | every latch rise exactly COLS shift-clock rises after the start of its row's shift | as dm_scan_rows | smtbmc yices, k-induction | proven (about 2 s) |
| dm_buffers | dotmatrix | no back-buffer write (APB or formatter) while its swap is pending; one text writer a clock; no text swap pending while the formatter writes | COLS 8, the whole block, APB4 master rules, result port free | smtbmc yices, k-induction | proven (about 2 s) |
| us_apb_master | uart_stream APB master | setup then access, controls stable until completion or timeout, PSTRB 0 and PWDATA 0 on reads, timeout after exactly TIMEOUT + 1 waiting clocks, one completion per request, completion and error reports matching the bus | slave answers free | smtbmc yices, k-induction | proven (under 10 s) |
| us_tx | uart_stream transmitter | one byte on the line at a time: a pop only on a tick, idle or at the end of a character; 16 ticks a bit; the line carries the frame latched at the pop; idle high | FIFO and ticks free | smtbmc yices, k-induction | proven (under 10 s) |
| us_rx | uart_stream receiver | the receiver rules of doc/uart_stream.rst section 5.2 against a model, every entry and flag clock by clock | line free, LINE_CFG changes only with a restart | smtbmc yices, k-induction | proven (under 10 s) |
| qe_count | quad_enc axis | POS changes by at most one count (POS_STEP) per filtered sample unless a command or an index reset acts; a step needs a sample tick; never a count on an illegal transition; OVF and UNF exactly with a step that sets POS and wraps (linear or modulo), the index reset taken from the index event as the page gives it | one axis, pins, ticks and configuration free | smtbmc yices, k-induction | proven (about 1 s) |
| qe_cmp | quad_enc axis | one compare match and one `cmp_out` pulse per crossing: a match exactly when the previous step landed on the enabled compare value; `cmp_out` the registered OR | as qe_count | smtbmc yices, k-induction | proven (about 1 s) |
| qe_apb | quad_enc | PSLVERR exactly on the rules of doc/quad_enc.rst section 5.4; no wait state; PRDATA 0 on writes and errors | NUM_AXES 2, APB4 master rules | smtbmc yices, k-induction | proven (about 2 s) |
| ld4_corr_sweep | corr at NUM_PAIRS 3, SRAM wrappers | corr's sweep properties (row corr) for the 80-bit lag word of the three pairs; both macros of a bank on the same request, address and write enable; a write stores the whole lag word with zero padding; never both banks written on one clock | as corr; the macros are blackboxes cut into free outputs | smtbmc yices, k-induction, depth 4 | proven (about 2 s) |
| ld4_interp_div | ld4_interp | the shared divider loaded on the schedule's clocks, three times a run, and finished exactly 17 clocks after each load; `ready` exactly 66 and `done` exactly 68 clocks after a load that no abort or soft reset cut, never otherwise; `busy` on clocks 1..67; no publish after an abort or soft reset in the run; results change only on a publish or soft reset | every input free, peak done pulses included, hard reset at any time | smtbmc yices, k-induction, depth 4 | proven (about 2 s) |

The adc_if proof was also run at SAMPLE_DIV 768 with LEAD_BITS 16 and at LEAD_BITS 0
(`read_slang -G`): both proven. abc pdr did not close adc_if within 300 s; k-induction
with the lemmas does.
