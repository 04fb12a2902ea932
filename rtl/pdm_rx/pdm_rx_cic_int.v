// pdm_rx CIC integrators of one channel: five 37-bit integrators in direct form, updated in
// a five-clock sweep after each captured bit, and the snapshot of the last one at the end of
// each window. Integrators wrap modulo 2^37; the combs recover the exact output.
`include "pdm_rx_defs.vh"

module pdm_rx_cic_int (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     restart,
    input  wire                     cap_strobe,
    input  wire                     cap_bit,
    input  wire                     cap_last,
    input  wire                     cap_act,
    output wire [`PD_CIC_WIDTH-1:0] snap
);

  localparam integer W = `PD_CIC_WIDTH;
  localparam [W-1:0] PLUS_ONE = {{(W - 1) {1'b0}}, 1'b1};
  localparam [W-1:0] MINUS_ONE = {W{1'b1}};

  reg  [W-1:0] int1_reg;
  reg  [W-1:0] int2_reg;
  reg  [W-1:0] int3_reg;
  reg  [W-1:0] int4_reg;
  reg  [W-1:0] int5_reg;
  reg  [W-1:0] snap_reg;
  // sweep_reg[k] is high on the clock integrator k + 2 adds its predecessor
  reg  [  3:0] sweep_reg;
  reg          last_reg;

  wire [W-1:0] int5_next = int5_reg + int4_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      int1_reg  <= {W{1'b0}};
      int2_reg  <= {W{1'b0}};
      int3_reg  <= {W{1'b0}};
      int4_reg  <= {W{1'b0}};
      int5_reg  <= {W{1'b0}};
      snap_reg  <= {W{1'b0}};
      sweep_reg <= 4'd0;
      last_reg  <= 1'b0;
    end else begin
      sweep_reg <= {sweep_reg[2:0], cap_strobe & cap_act};
      if (cap_strobe) begin
        last_reg <= cap_last;
        if (cap_act) begin
          int1_reg <= int1_reg + (cap_bit ? PLUS_ONE : MINUS_ONE);
        end else begin
          // an inactive channel holds its state at zero, so it starts afresh
          int1_reg <= {W{1'b0}};
          int2_reg <= {W{1'b0}};
          int3_reg <= {W{1'b0}};
          int4_reg <= {W{1'b0}};
          int5_reg <= {W{1'b0}};
        end
      end
      if (sweep_reg[0]) begin
        int2_reg <= int2_reg + int1_reg;
      end
      if (sweep_reg[1]) begin
        int3_reg <= int3_reg + int2_reg;
      end
      if (sweep_reg[2]) begin
        int4_reg <= int4_reg + int3_reg;
      end
      if (sweep_reg[3]) begin
        int5_reg <= int5_next;
        if (last_reg) begin
          snap_reg <= int5_next;
        end
      end
    end
  end

  assign snap = snap_reg;

endmodule
