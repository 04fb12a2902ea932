// Bound checker of trig: fixed two-clock latency of the tagged stream, trigger only when
// enabled, at most one trigger per arm, first-channel mask and baseline range invariants, for
// every channel (channels 1 and up packed in lanes on the *1 ports).
module trig_chk #(
    parameter int NUM_CHANNELS = 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           soft_reset,
    input logic                           arm,
    input logic [       NUM_CHANNELS-1:0] cfg_ch_en,
    input logic                           trig_enable,
    input logic                           sw_trig_req,
    input logic                           s_valid,
    input logic [                    7:0] s_x0,
    input logic [ 8*(NUM_CHANNELS-1)-1:0] s_x1,
    input logic [       NUM_CHANNELS-1:0] s_err,
    input logic                           m_valid,
    input logic [                    7:0] m_x0,
    input logic [ 8*(NUM_CHANNELS-1)-1:0] m_x1,
    input logic [       NUM_CHANNELS-1:0] m_err,
    input logic                           m_trig,
    input logic [       NUM_CHANNELS-1:0] m_first,
    input logic                           trig_out,
    input logic [                   15:0] base0,
    input logic [16*(NUM_CHANNELS-1)-1:0] base1,
    input logic [       NUM_CHANNELS-1:0] active
);

  // Largest baseline: X = 127 * 256 in Q8.8; the baseline never leaves the range of X.
  localparam logic signed [15:0] BASE_MAX = 16'sh7F00;

  wire  tagged_trigger = m_valid && m_trig;

  // A trigger tagged on clock e was judged on its entry clock e - 2 against the fired flag,
  // which an arm or soft reset clears from the clock after it. So a second trigger is legal
  // only after such a clear on a clock from e1 - 1 to e2 - 3, where e1 and e2 are the two
  // tagging clocks; seen two clocks late, that is a clear on e1 + 1 .. e2 - 1.
  logic clear_d1_reg;
  logic clear_d2_reg;
  logic trig_since_arm_reg;

  // Edges with rst_n high since the last reset edge, saturating at RESET_REACH: $past(x, N)
  // reads a clock after that reset edge only while this is at least N. A property that looks
  // back past its own first clock requires it in its consequent, so that an event the reset
  // should have cleared fails instead of matching a sample from before the reset.
  localparam int RESET_REACH = 2;
  int clocks_since_reset_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) clocks_since_reset_reg <= 0;
    else if (clocks_since_reset_reg < RESET_REACH)
      clocks_since_reset_reg <= clocks_since_reset_reg + 1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_d1_reg       <= 1'b0;
      clear_d2_reg       <= 1'b0;
      trig_since_arm_reg <= 1'b0;
    end else begin
      clear_d1_reg <= arm || soft_reset;
      clear_d2_reg <= clear_d1_reg;
      if (tagged_trigger) trig_since_arm_reg <= 1'b1;
      else if (clear_d2_reg) trig_since_arm_reg <= 1'b0;
    end
  end

  property p_latency;
    @(posedge clk) disable iff (!rst_n) s_valid |-> ##2 m_valid;
  endproperty
  a_latency :
  assert property (p_latency)
  else $error("trig: m_valid not 2 clocks after s_valid");

  property p_no_extra_valid;
    @(posedge clk) disable iff (!rst_n) m_valid |-> $past(
        s_valid, 2
    ) && clocks_since_reset_reg >= 2;
  endproperty
  a_no_extra_valid :
  assert property (p_no_extra_valid)
  else $error("trig: m_valid without s_valid 2 clocks before");

  property p_data_forwarded;
    @(posedge clk) disable iff (!rst_n) m_valid |-> (m_x0 == $past(
        s_x0, 2
    ) && m_x1 == $past(
        s_x1, 2
    ) && m_err == $past(
        s_err, 2
    ) && clocks_since_reset_reg >= 2);
  endproperty
  a_data_forwarded :
  assert property (p_data_forwarded)
  else $error("trig: tagged sample differs from the input sample");

  property p_trig_with_valid;
    @(posedge clk) disable iff (!rst_n) (m_trig || m_first != '0) |-> m_valid && m_trig;
  endproperty
  a_trig_with_valid :
  assert property (p_trig_with_valid)
  else $error("trig: trigger tag or mask outside a tagged trigger sample");

  property p_trig_out;
    @(posedge clk) disable iff (!rst_n) trig_out == tagged_trigger;
  endproperty
  a_trig_out :
  assert property (p_trig_out)
  else $error("trig: trig_out differs from m_valid & m_trig");

  property p_trig_only_enabled;
    @(posedge clk) disable iff (!rst_n) tagged_trigger |-> $past(
        trig_enable, 2
    ) && !$past(
        soft_reset, 1
    ) && !$past(
        soft_reset, 2
    ) && clocks_since_reset_reg >= 2;
  endproperty
  a_trig_only_enabled :
  assert property (p_trig_only_enabled)
  else $error("trig: trigger on a sample that entered while not enabled");

  property p_once_per_arm;
    @(posedge clk) disable iff (!rst_n) tagged_trigger |-> !trig_since_arm_reg;
  endproperty
  a_once_per_arm :
  assert property (p_once_per_arm)
  else $error("trig: second trigger without an arm in between");

  property p_first_enabled;
    @(posedge clk) disable iff (!rst_n) tagged_trigger |-> (m_first & ~$past(
        cfg_ch_en, 2
    )) == '0 && clocks_since_reset_reg >= 2;
  endproperty
  a_first_enabled :
  assert property (p_first_enabled)
  else $error("trig: first-channel mask names a disabled channel");

  property p_trig_has_cause;
    @(posedge clk) disable iff (!rst_n) tagged_trigger |-> m_first != '0 || ($past(
        sw_trig_req, 2
    ) && clocks_since_reset_reg >= 2);
  endproperty
  a_trig_has_cause :
  assert property (p_trig_has_cause)
  else $error("trig: trigger with neither a crossing nor a software request");

  // The mask names a crossing, not a level: the channel's detector was inactive before the
  // trigger sample's update (the clock before the tag) and active after it (on the tag).
  property p_first_is_rise;
    @(posedge clk) disable iff (!rst_n) tagged_trigger |-> ((m_first & ~active) == '0) &&
      ((m_first & $past(
        active
    )) == '0) && clocks_since_reset_reg >= 1;
  endproperty
  a_first_is_rise :
  assert property (p_first_is_rise)
  else $error("trig: first-channel mask names a channel that did not cross on this sample");

  // Every channel's baseline, lane c for channel c.
  wire [16*NUM_CHANNELS-1:0] bases = {base1, base0};

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : gen_channel
    property p_base_range;
      @(posedge clk) disable iff (!rst_n) $signed(
          bases[16*ch+:16]
      ) <= BASE_MAX;
    endproperty
    a_base_range :
    assert property (p_base_range)
    else $error("trig: baseline of channel %0d outside the range of the samples", ch);

    // Cover point: a crossing trigger on this channel alone.
    c_trig :
    cover property (@(posedge clk) disable iff (!rst_n)
        tagged_trigger && m_first == NUM_CHANNELS'(1 << ch));
  end

  property p_soft_reset_clears;
    @(posedge clk) disable iff (!rst_n)
      soft_reset |=> base0 == 16'd0 && base1 == '0 && active == '0;
  endproperty
  a_soft_reset_clears :
  assert property (p_soft_reset_clears)
  else $error("trig: soft reset did not clear the baselines and detectors");

  // Cover points: a crossing trigger on every channel at once, a software trigger with no
  // crossing, and a crossing that is ignored because the trigger already fired.
  c_trig_both :
  cover property (@(posedge clk) disable iff (!rst_n) tagged_trigger && m_first == '1);
  c_trig_software :
  cover property (@(posedge clk) disable iff (!rst_n) tagged_trigger && m_first == '0);
  c_rise_after_fire :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_trig && trig_since_arm_reg && $past(
      trig_enable, 2
  ) && (active & ~$past(
      active, 1
  )) != '0 && clocks_since_reset_reg >= 2);

endmodule
