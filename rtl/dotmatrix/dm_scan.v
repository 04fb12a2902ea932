// Row scanner of dotmatrix: slot sequencing (priming slot, then rows 0..7), dead time,
// brightness on OE, the column shifter with its underrun rule, the column walker, the frame
// boundary, and the pin flops. doc/dotmatrix.rst, section 5.
`include "dotmatrix_defs.vh"

module dm_scan #(
    parameter integer COLS = `DM_COLS
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // configuration (CTRL, SCAN, BRIGHT)
    input  wire                    cfg_en,
    input  wire                    cfg_blank,
    input  wire                    cfg_mode,
    input  wire [             7:0] cfg_dead,
    input  wire [             2:0] cfg_shift_div,
    input  wire [            15:0] cfg_step,
    input  wire [             6:0] cfg_bright,
    // text state for the walker
    input  wire [             5:0] front_len,
    input  wire                    scrolling,
    input  wire                    scrolling_next,
    input  wire [             5:0] offset_char_next,
    input  wire [             2:0] offset_col_next,
    // renderer: position out (stage 0), bit back (stage 1)
    output wire [             4:0] rd_char_index,
    output wire [$clog2(COLS)-1:0] rd_col,
    output wire                    text_visible,
    output wire [             2:0] glyph_col,
    output wire [             2:0] shift_row,
    output wire                    mode_active,
    input  wire                    pixel_bit,
    // events and state
    output wire                    frame_bnd,
    output wire                    underrun,
    output wire                    running,
    // display pins
    output wire                    m_col_sdata,
    output wire                    m_col_sclk,
    output wire                    m_col_latch,
    output wire                    m_col_oe_n,
    output wire [             7:0] m_row
);

  localparam integer IDX_W = $clog2(COLS);
  localparam integer LAST_BIT_VALUE = COLS - 1;
  localparam [IDX_W-1:0] LAST_BIT = LAST_BIT_VALUE[IDX_W-1:0];
  localparam [2:0] LAST_CELL_COL = `DM_CELL_COLS - 1;
  localparam [5:0] LAST_LEVEL = 6'd63;  // DM_LEVELS - 1

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PRE = 2'd1;
  localparam [1:0] ST_LIT = 2'd2;
  localparam [1:0] ST_POST = 2'd3;

  // stage 0: slot state
  reg  [      1:0] state_reg;
  reg  [      1:0] state_next;
  reg              prime_reg;
  reg              prime_next;
  reg  [      2:0] row_reg;
  reg  [      2:0] row_next;
  reg              ready_reg;
  reg              ready_next;
  reg  [      7:0] dcount_reg;
  reg  [      7:0] dcount_next;
  reg  [     15:0] scount_reg;
  reg  [     15:0] scount_next;
  reg  [      5:0] level_reg;
  reg  [      5:0] level_next;
  // frame values of SCAN and BRIGHT
  reg  [      7:0] dead_reg;
  reg  [      7:0] dead_next;
  reg  [      2:0] hdiv_reg;
  reg  [      2:0] hdiv_next;
  reg  [     15:0] step_reg;
  reg  [     15:0] step_next;
  reg  [      6:0] bright_reg;
  reg  [      6:0] bright_next;
  // shifter and walker
  reg              shift_active_reg;
  reg              shift_active_next;
  reg              shift_done_reg;
  reg              shift_done_next;
  reg  [IDX_W-1:0] bit_reg;
  reg  [IDX_W-1:0] bit_next;
  reg  [      3:0] phase_reg;
  reg  [      3:0] phase_next;
  reg  [      2:0] shift_row_reg;
  reg  [      2:0] shift_row_next;
  reg  [      5:0] walk_char_reg;
  reg  [      5:0] walk_char_next;
  reg  [      2:0] walk_col_reg;
  reg  [      2:0] walk_col_next;
  // events, high in cycle 0 of their slot
  reg              bnd_reg;
  reg              bnd_next;
  reg              underrun_reg;
  reg              underrun_next;
  reg              mode_reg;
  // stage 1: decoded controls; stage 2: pins
  reg              latch_d1_reg;
  reg              sclk_d1_reg;
  reg              oe_d1_reg;
  reg              data_d1_reg;
  reg  [      7:0] row_d1_reg;
  reg              sdata_pin_reg;
  reg              sclk_pin_reg;
  reg              latch_pin_reg;
  reg              oe_n_pin_reg;
  reg  [      7:0] row_pin_reg;

  wire             slot_pre_end = (dcount_reg == dead_reg - 8'd1);
  wire [      3:0] phase_last = {hdiv_reg, 1'b1};  // 2H - 1
  wire             bit_end = shift_active_reg & (phase_reg == phase_last);
  wire             shift_finishing = bit_end & (bit_reg == LAST_BIT);
  wire [      2:0] row_after = prime_reg ? 3'd0 : row_reg + 3'd1;

  always @* begin
    state_next        = state_reg;
    prime_next        = prime_reg;
    row_next          = row_reg;
    ready_next        = ready_reg;
    dcount_next       = dcount_reg;
    scount_next       = scount_reg;
    level_next        = level_reg;
    dead_next         = dead_reg;
    hdiv_next         = hdiv_reg;
    step_next         = step_reg;
    bright_next       = bright_reg;
    shift_active_next = shift_active_reg;
    shift_done_next   = shift_done_reg;
    bit_next          = bit_reg;
    phase_next        = phase_reg;
    shift_row_next    = shift_row_reg;
    walk_char_next    = walk_char_reg;
    walk_col_next     = walk_col_reg;
    bnd_next          = 1'b0;
    underrun_next     = 1'b0;

    // Shifter: H clocks low, H clocks high per bit; the walker moves with the bit.
    if (shift_active_reg) begin
      if (bit_end) begin
        phase_next = 4'd0;
        if (bit_reg == LAST_BIT) begin
          shift_active_next = 1'b0;
          shift_done_next   = 1'b1;
        end else begin
          bit_next = bit_reg + 1'b1;
          if (walk_col_reg == LAST_CELL_COL) begin
            walk_col_next = 3'd0;
            walk_char_next = (scrolling && (walk_char_reg == front_len)) ? 6'd0 :
                walk_char_reg + 6'd1;
          end else begin
            walk_col_next = walk_col_reg + 3'd1;
          end
        end
      end else begin
        phase_next = phase_reg + 4'd1;
      end
    end

    case (state_reg)
      ST_IDLE: begin
        // enable: the priming slot, with this frame's SCAN and BRIGHT
        state_next  = ST_PRE;
        prime_next  = 1'b1;
        ready_next  = 1'b0;
        dcount_next = 8'd0;
        dead_next   = cfg_dead;
        hdiv_next   = cfg_shift_div;
        step_next   = cfg_step;
        bright_next = cfg_bright;
        bnd_next    = 1'b1;
      end
      ST_PRE: begin
        if (slot_pre_end) begin
          state_next        = ST_LIT;
          scount_next       = 16'd0;
          level_next        = 6'd0;
          // the next row's shift starts with the lit window
          shift_active_next = 1'b1;
          shift_done_next   = 1'b0;
          bit_next          = {IDX_W{1'b0}};
          phase_next        = 4'd0;
          shift_row_next    = row_after;
          walk_char_next    = scrolling_next ? offset_char_next : 6'd0;
          walk_col_next     = scrolling_next ? offset_col_next : 3'd0;
        end else begin
          dcount_next = dcount_reg + 8'd1;
        end
      end
      ST_LIT: begin
        if (scount_reg == step_reg - 16'd1) begin
          scount_next = 16'd0;
          if (level_reg == LAST_LEVEL) begin
            state_next  = ST_POST;
            dcount_next = 8'd0;
          end else begin
            level_next = level_reg + 6'd1;
          end
        end else begin
          scount_next = scount_reg + 16'd1;
        end
      end
      default: begin
        if (slot_pre_end) begin
          // Slot end: the next row is ready only if its shift has finished by now; an
          // unfinished shift is abandoned and the slot stays dark.
          state_next        = ST_PRE;
          dcount_next       = 8'd0;
          prime_next        = 1'b0;
          row_next          = row_after;
          ready_next        = shift_done_reg | shift_finishing;
          underrun_next     = ~(shift_done_reg | shift_finishing);
          shift_active_next = 1'b0;
          shift_done_next   = 1'b0;
          phase_next        = 4'd0;
          bnd_next          = (row_after == 3'd7);
          if (row_after == 3'd0) begin
            dead_next   = cfg_dead;
            hdiv_next   = cfg_shift_div;
            step_next   = cfg_step;
            bright_next = cfg_bright;
          end
        end else begin
          dcount_next = dcount_reg + 8'd1;
        end
      end
    endcase

    // Disable returns everything to idle; the next enable starts with a priming slot.
    if (!cfg_en) begin
      state_next        = ST_IDLE;
      prime_next        = 1'b0;
      row_next          = 3'd0;
      ready_next        = 1'b0;
      dcount_next       = 8'd0;
      scount_next       = 16'd0;
      level_next        = 6'd0;
      shift_active_next = 1'b0;
      shift_done_next   = 1'b0;
      bit_next          = {IDX_W{1'b0}};
      phase_next        = 4'd0;
      bnd_next          = 1'b0;
      underrun_next     = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_IDLE;
      prime_reg        <= 1'b0;
      row_reg          <= 3'd0;
      ready_reg        <= 1'b0;
      dcount_reg       <= 8'd0;
      scount_reg       <= 16'd0;
      level_reg        <= 6'd0;
      dead_reg         <= `DM_SCAN_DEAD_RESET;
      hdiv_reg         <= `DM_SCAN_SHIFT_DIV_RESET;
      step_reg         <= `DM_SCAN_STEP_RESET;
      bright_reg       <= `DM_BRIGHT_RESET;
      shift_active_reg <= 1'b0;
      shift_done_reg   <= 1'b0;
      bit_reg          <= {IDX_W{1'b0}};
      phase_reg        <= 4'd0;
      shift_row_reg    <= 3'd0;
      walk_char_reg    <= 6'd0;
      walk_col_reg     <= 3'd0;
      bnd_reg          <= 1'b0;
      underrun_reg     <= 1'b0;
      mode_reg         <= 1'b0;
    end else begin
      state_reg        <= state_next;
      prime_reg        <= prime_next;
      row_reg          <= row_next;
      ready_reg        <= ready_next;
      dcount_reg       <= dcount_next;
      scount_reg       <= scount_next;
      level_reg        <= level_next;
      dead_reg         <= dead_next;
      hdiv_reg         <= hdiv_next;
      step_reg         <= step_next;
      bright_reg       <= bright_next;
      shift_active_reg <= shift_active_next;
      shift_done_reg   <= shift_done_next;
      bit_reg          <= bit_next;
      phase_reg        <= phase_next;
      shift_row_reg    <= shift_row_next;
      walk_char_reg    <= walk_char_next;
      walk_col_reg     <= walk_col_next;
      bnd_reg          <= bnd_next;
      underrun_reg     <= underrun_next;
      // the mode in use changes only at the frame boundary
      if (bnd_reg) begin
        mode_reg <= cfg_mode;
      end
    end
  end

  // Stage 1: controls decoded from the slot state, aligned with the renderer's stage.
  wire lit_slot = ready_reg & ~prime_reg;
  wire latch_c = (state_reg == ST_PRE) & lit_slot & (dcount_reg <= {5'd0, hdiv_reg});
  wire row_on_c = (state_reg == ST_LIT) & lit_slot;
  wire oe_on_c = row_on_c & ({1'b0, level_reg} < bright_reg);
  wire sclk_c = shift_active_reg & (phase_reg > {1'b0, hdiv_reg});

  always @(posedge clk) begin
    if (!rst_n) begin
      latch_d1_reg  <= 1'b0;
      sclk_d1_reg   <= 1'b0;
      oe_d1_reg     <= 1'b0;
      data_d1_reg   <= 1'b0;
      row_d1_reg    <= 8'd0;
      sdata_pin_reg <= 1'b0;
      sclk_pin_reg  <= 1'b0;
      latch_pin_reg <= 1'b0;
      oe_n_pin_reg  <= 1'b1;
      row_pin_reg   <= 8'd0;
    end else begin
      latch_d1_reg  <= latch_c;
      sclk_d1_reg   <= sclk_c;
      oe_d1_reg     <= oe_on_c & ~cfg_blank;
      data_d1_reg   <= shift_active_reg;
      row_d1_reg    <= (row_on_c & ~cfg_blank) ? (8'd1 << row_reg) : 8'd0;
      sdata_pin_reg <= data_d1_reg & pixel_bit;
      sclk_pin_reg  <= sclk_d1_reg;
      latch_pin_reg <= latch_d1_reg;
      oe_n_pin_reg  <= ~oe_d1_reg;
      row_pin_reg   <= row_d1_reg;
    end
  end

  assign rd_char_index = walk_char_reg[4:0];
  assign rd_col = bit_reg;
  assign text_visible = (walk_char_reg < front_len) & (walk_col_reg != LAST_CELL_COL);
  assign glyph_col = walk_col_reg;
  assign shift_row = shift_row_reg;
  assign mode_active = mode_reg;
  assign frame_bnd = bnd_reg;
  assign underrun = underrun_reg;
  assign running = (state_reg != ST_IDLE);
  assign m_col_sdata = sdata_pin_reg;
  assign m_col_sclk = sclk_pin_reg;
  assign m_col_latch = latch_pin_reg;
  assign m_col_oe_n = oe_n_pin_reg;
  assign m_row = row_pin_reg;

endmodule
