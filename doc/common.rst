=====================================
Companion blocks: common conventions
=====================================

The companion blocks of the delay meter (``uart_stream``, ``loran_delay4``, ``pdm_rx``,
``quad_enc``, ``dotmatrix``) are each their own top, usable alone, with their own page in
``doc/``, file lists, tests, checkers, proofs and flow settings. This page gives what they
share: the clock and reset rules, the APB register conventions and the shared RTL pieces.
``loran_delay`` itself is described in ``spec.rst`` and keeps its own register slave.

1. Clock, reset and I/O
=======================

- One clock ``clk`` at 50 MHz (the APB PCLK) and one synchronous active-low reset
  ``rst_n`` (the APB PRESETn, synchronized outside the block), with no minimum length: one
  edge with ``rst_n`` low is a complete reset. Every register with control meaning is
  reset; data storage (FIFO words, frame buffers) is not, and nothing reads it before it
  is written.
- Every interface clock a block produces (converter clock, PDM clock, shift clock, baud
  ticks) is a registered data output or a one-clock enable inside the block, never a clock.
- Every asynchronous input passes ``sync_2ff`` (section 4) before any logic sees it; the
  block's timing tables count its two clocks of latency.
- The SDC of each block has one 20 ns clock and a delay on every port, each with its reason,
  as ``flow/constraint.sdc`` does for ``loran_delay``.

2. APB register slave (``apb_reg_if``)
======================================

Every companion block's APB4 slave follows ``loran_delay``'s conventions:

- 12-bit byte address, 32-bit registers on word-aligned offsets; PSTRB honoured per byte
  lane (a write merges PWDATA into the lanes whose strobe is set, and value checks apply to
  the merged value); PPROT accepted and ignored; reads ignore PSTRB.
- PSLVERR, with no effect and PRDATA 0, for an unmapped or unaligned address, a write to a
  read-only register, a refused value and a refused state (the block's page lists them).
- PRDATA, PREADY and PSLVERR are flop outputs. Register accesses complete with no wait
  state; a block that fetches a word (from a RAM or a sequential unit) states its bound.
- Offset 0x000 is ID, read-only: bits 31:16 two ASCII letters naming the block, bits 15:8
  the major and 7:0 the minor version. Access types as in ``registers.rst``: RW, RO, W1C
  (write one to clear), SC (write one to act, self-clearing, reads 0). Unlisted bits read 0
  and are ignored on write.
- ``irq`` is a level output from a flop: the OR of IRQ_STATUS AND IRQ_ENABLE. IRQ_STATUS
  bits are sticky causes, set by their events whether or not enabled, cleared by writing 1.

=============  ====  ==========  ================================================
block          ID    value       meaning
=============  ====  ==========  ================================================
uart_stream    "US"  0x55530100  UART streamer, version 1.0
loran_delay4   "L4"  0x4C340100  four-channel delay meter, version 1.0
pdm_rx         "PD"  0x50440100  PDM decimation front end, version 1.0
quad_enc       "QE"  0x51450100  quadrature encoder counter, version 1.0
dotmatrix      "DM"  0x444D0100  dot-matrix display driver, version 1.0
=============  ====  ==========  ================================================

``rtl/apb_reg_if.v`` is the shared front end. It turns the APB handshake into a register
file interface and owns the response flops; the block's register file owns the decode,
the registers and every refusal rule::

    s_apb_* ──> apb_reg_if ──reg_setup, reg_addr, reg_write, reg_wdata, reg_wmask──> register
                   │  ^                                                               file
                   │  └──reg_rdata, reg_refuse, reg_fetch (setup phase, combinational)──┘
                   │  └──reg_fetch_valid, reg_fetch_data (a fetched word, later)
                   └──reg_wr_en, reg_rd_en (completion of an accepted transfer)

================  ===  =====  ==========================================================
port              dir  width  meaning
================  ===  =====  ==========================================================
reg_setup         out  1      the transfer is in its setup phase (PSEL and not PENABLE)
reg_addr          out  12     PADDR; holds from the setup phase to completion
reg_write         out  1      PWRITE; holds likewise
reg_wdata         out  32     PWDATA; holds likewise
reg_wmask         out  32     PSTRB expanded to a bit mask (lane n gives bits 8n+7:8n)
reg_rdata         in   32     value of the register at ``reg_addr`` (sampled in setup)
reg_refuse        in   1      the transfer at ``reg_addr`` is refused (sampled in setup)
reg_fetch         in   1      the read's word comes later on ``reg_fetch_valid``
reg_fetch_valid   in   1      one-clock pulse with the fetched word; PREADY rises after it
reg_fetch_data    in   32     the fetched word
reg_wr_en         out  1      an accepted write completes on this clock: apply it
reg_rd_en         out  1      an accepted read completes on this clock (pop a FIFO here)
================  ===  =====  ==========================================================

Timing of a write and a read with no wait state (``S`` setup phase, ``A`` access phase)::

    clk        _/‾\_/‾\_/‾\_/‾\_
    PSEL       __/‾‾‾‾‾‾‾\______
    PENABLE    ______/‾‾‾\______
    phase         S   A
    reg_setup  __/‾‾‾\__________   decode, refuse and read value sampled at the end of S
    PREADY     ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾   high except while a fetch is outstanding
    PRDATA     ______<rd>_______   from a flop loaded at the end of S; 0 otherwise
    reg_wr_en  ______/‾‾‾\______   write completes at the end of A (accepted writes only)

A refusal decided in the setup phase stands for the whole transfer: a register file whose
state can change between setup and completion in a way that would alter the decision holds
that state for one clock, or refuses on both sides of the change. The checker
``apb_slave_chk`` (bound to every ``apb_reg_if`` by ``checkers/apb_reg_if_bind.sv``) asserts
the handshake rules, the wait bound, PSLVERR only on completion and PRDATA 0 on errors and
writes.

3. Synchronous FIFO (``sync_fifo``)
===================================

``rtl/sync_fifo.v``: flops, parameters WIDTH (at least 1) and DEPTH (a power of two, at
least 2; any other value fails at elaboration). One push and one pop a clock; the head word
is on ``pop_data`` whenever ``empty`` is low (first-word fall-through); ``level`` counts the
words held, 0..DEPTH.

============  ===  ==================  =================================================
port          dir  width               meaning
============  ===  ==================  =================================================
clear         in   1                   synchronous flush: empty on the next clock
push          in   1                   write ``push_data`` at the tail
push_data     in   WIDTH
pop           in   1                   remove the head word
pop_data      out  WIDTH               the head word (undefined when empty)
empty         out  1                   level is 0
full          out  1                   level is DEPTH
level         out  clog2(DEPTH+1)      words held
============  ===  ==================  =================================================

A push into a full FIFO is dropped unless a pop on the same clock frees a slot; the user
counts the dropped push as its overrun (``push & full & ~pop``). A pop of an empty FIFO
does nothing, also when a push comes on the same clock (that word is stored). ``clear``
wins over push and pop. ``checkers/sync_fifo_chk.sv`` asserts the level bound, the flags,
the pointer distance, the dropped push, the ignored pop and the flush.

4. Synchronizer and RAM wrappers
================================

``rtl/sync_2ff.v`` is the only synchronizer: two flops reset to 0, so a synchronized input
reads 0 for the two clocks after reset release whatever its pin does. A block whose input
idles high (a UART line) inverts before and after the synchronizer, so that it reads idle
from reset on. The SRAM wrappers ``rtl/sram_1p_*.v`` are shared in the same way; a block
needing another macro shape adds its own wrapper beside them.

5. Repository layout of a block
===============================

=====================================  ==================================================
path                                   contents
=====================================  ==================================================
``doc/<block>.rst``                    the block's page: ports, registers, timing, tests
``rtl/<block>/<block>.f``              RTL file list (shared files by their ``rtl/`` path)
``rtl/<block>/``                       the block's modules and ``<block>_defs.vh``
``checkers/<block>/checkers.f``        its checkers and binds (shared ones by path)
``tests/<block>/test.mk``              its tests; benches and models beside it
``tests/cases/<block>/``               stimulus the project generates for it
``formal/<block>/``                    its proofs and ``formal.mk``
``flow/<block>/``                      ``config.mk`` and ``constraint.sdc``
=====================================  ==================================================

Make targets: ``lint-<block>`` and ``elab-<block>`` (part of ``make lint`` and
``make elab``), ``make run-<test>``, ``make formal-<proof>``, ``make synth BLOCK=<block>``
and ``make pnr BLOCK=<block>``. A block's tests join ``make coverage`` and ``make mutants``
at its release.
