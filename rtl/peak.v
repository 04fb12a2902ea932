// Peak finder: running argmax over the correlator's final sweep, one lag a clock, with the
// two neighbouring values of the winner and an out-of-range flag for a peak at +-MAX_LAG.
// Ties go to the smaller |lag|; between +k and -k the first visited, -k, is kept.
`include "loran_delay_defs.vh"

module peak #(
    parameter integer MAX_LAG = `LD_MAX_LAG
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        soft_reset,
    // The port name is the specification's; Verilator only renames it in its C++ model.
    /* verilator lint_off SYMRSVDWORD */
    input  wire        abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire        s_pk_valid,
    input  wire [ 8:0] s_pk_index,
    input  wire [25:0] s_pk_value,
    input  wire        s_pk_first,
    input  wire        s_pk_last,
    output wire        done,
    output wire [ 8:0] result_lag,
    output wire [25:0] result_value,
    output wire [25:0] result_prev,
    output wire [25:0] result_next,
    output wire        result_oor
);

  // The lag range is fixed by the correlator's RAM plan.
  generate
    if (MAX_LAG != `LD_MAX_LAG) begin : gen_bad_max_lag
      peak_illegal_max_lag u_illegal_max_lag ();
    end
  endgenerate

  localparam integer VALUE_WIDTH = `LD_ACC_WIDTH;
  localparam [8:0] LAG_OFFSET = MAX_LAG[8:0];
  localparam [7:0] MAG_END = MAX_LAG[7:0];

  // Pipeline: stage 1 registers the stream with the lag, its magnitude and the value of the
  // lag before it; stage 2 compares against the best so far; stage 3 publishes the results.
  // An abort drops a sweep still in the pipeline (the correlator's last lag leaves it up to
  // three clocks before done) and keeps the published results; a soft reset also clears them.
  wire                   drop = soft_reset | abort;
  reg                    in_valid_reg;
  reg                    in_first_reg;
  reg                    in_last_reg;
  reg  [            8:0] in_lag_reg;
  reg  [            7:0] in_mag_reg;
  reg  [VALUE_WIDTH-1:0] in_value_reg;
  reg  [VALUE_WIDTH-1:0] in_prev_reg;
  wire [VALUE_WIDTH-1:0] in_prev_next;
  wire                   in_first_next;
  wire                   in_last_next;

  // Best so far in the current sweep. next_pending: the winner was the previous lag, so the
  // value arriving now is its right-hand neighbour.
  reg                    sweep_active_reg;
  reg                    sweep_active_next;
  reg                    next_pending_reg;
  reg                    next_pending_next;
  reg  [            8:0] best_lag_reg;
  reg  [            8:0] best_lag_next;
  reg  [            7:0] best_mag_reg;
  reg  [            7:0] best_mag_next;
  reg  [VALUE_WIDTH-1:0] best_value_reg;
  reg  [VALUE_WIDTH-1:0] best_value_next;
  reg  [VALUE_WIDTH-1:0] best_prev_reg;
  reg  [VALUE_WIDTH-1:0] best_prev_next;
  reg  [VALUE_WIDTH-1:0] best_next_reg;
  reg  [VALUE_WIDTH-1:0] best_next_next;
  reg                    sweep_end_reg;
  reg                    sweep_end_next;

  reg                    done_reg;
  reg  [            8:0] result_lag_reg;
  reg  [VALUE_WIDTH-1:0] result_value_reg;
  reg  [VALUE_WIDTH-1:0] result_prev_reg;
  reg  [VALUE_WIDTH-1:0] result_next_reg;
  reg                    result_oor_reg;

  wire [            8:0] lag_in;
  wire [            7:0] mag_in;
  wire                   value_greater;
  wire                   value_equal;
  wire                   closer;
  wire                   replace;

  // Lag k = kk - MAX_LAG and |k|; kk is at most 2 * MAX_LAG, so |k| fits in 8 bits.
  assign lag_in = s_pk_index - LAG_OFFSET;
  assign mag_in = lag_in[8] ? 8'd0 - lag_in[7:0] : lag_in[7:0];

  // Lags arrive on consecutive clocks, so the value held in stage 1 is R[k-1] of the new lag.
  assign in_prev_next = s_pk_first ? {VALUE_WIDTH{1'b0}} : in_value_reg;
  assign in_first_next = s_pk_valid && s_pk_first;
  assign in_last_next = s_pk_valid && s_pk_last;

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      in_valid_reg <= 1'b0;
      in_first_reg <= 1'b0;
      in_last_reg  <= 1'b0;
    end else begin
      in_valid_reg <= s_pk_valid;
      in_first_reg <= in_first_next;
      in_last_reg  <= in_last_next;
    end
  end

  always @(posedge clk) begin
    if (s_pk_valid) begin
      in_lag_reg   <= lag_in;
      in_mag_reg   <= mag_in;
      in_value_reg <= s_pk_value;
      in_prev_reg  <= in_prev_next;
    end
  end

  // Stage 2: one signed value compare and one magnitude compare against the best so far.
  assign value_greater = $signed(in_value_reg) > $signed(best_value_reg);
  assign value_equal = (in_value_reg == best_value_reg);
  assign closer = (in_mag_reg < best_mag_reg);
  assign replace = in_valid_reg && (in_first_reg || value_greater || (value_equal && closer));

  always @* begin
    sweep_active_next = sweep_active_reg;
    next_pending_next = next_pending_reg;
    best_lag_next     = best_lag_reg;
    best_mag_next     = best_mag_reg;
    best_value_next   = best_value_reg;
    best_prev_next    = best_prev_reg;
    best_next_next    = best_next_reg;
    sweep_end_next    = 1'b0;
    if (in_valid_reg) begin
      if (in_first_reg) begin
        sweep_active_next = 1'b1;
      end else if (in_last_reg) begin
        sweep_active_next = 1'b0;
      end
      sweep_end_next = in_last_reg && (sweep_active_reg || in_first_reg);
      if (replace) begin
        best_lag_next     = in_lag_reg;
        best_mag_next     = in_mag_reg;
        best_value_next   = in_value_reg;
        best_prev_next    = in_prev_reg;
        // The last lag has no right-hand neighbour inside the range.
        best_next_next    = {VALUE_WIDTH{1'b0}};
        next_pending_next = !in_last_reg;
      end else begin
        if (next_pending_reg) begin
          best_next_next = in_value_reg;
        end
        next_pending_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      sweep_active_reg <= 1'b0;
      next_pending_reg <= 1'b0;
      sweep_end_reg    <= 1'b0;
    end else begin
      sweep_active_reg <= sweep_active_next;
      next_pending_reg <= next_pending_next;
      sweep_end_reg    <= sweep_end_next;
    end
  end

  // The first lag of each sweep loads these unconditionally before anything reads them.
  always @(posedge clk) begin
    best_lag_reg   <= best_lag_next;
    best_mag_reg   <= best_mag_next;
    best_value_reg <= best_value_next;
    best_prev_reg  <= best_prev_next;
    best_next_reg  <= best_next_next;
  end

  // Stage 3: results change only together with done and hold until the next sweep's done.
  always @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      done_reg         <= 1'b0;
      result_lag_reg   <= 9'd0;
      result_value_reg <= {VALUE_WIDTH{1'b0}};
      result_prev_reg  <= {VALUE_WIDTH{1'b0}};
      result_next_reg  <= {VALUE_WIDTH{1'b0}};
      result_oor_reg   <= 1'b0;
    end else if (abort) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= sweep_end_reg;
      if (sweep_end_reg) begin
        result_lag_reg   <= best_lag_reg;
        result_value_reg <= best_value_reg;
        result_prev_reg  <= best_prev_reg;
        result_next_reg  <= best_next_reg;
        result_oor_reg   <= (best_mag_reg == MAG_END);
      end
    end
  end

  assign done         = done_reg;
  assign result_lag   = result_lag_reg;
  assign result_value = result_value_reg;
  assign result_prev  = result_prev_reg;
  assign result_next  = result_next_reg;
  assign result_oor   = result_oor_reg;

endmodule
