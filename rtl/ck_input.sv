// Antenna input stage

module ck_input
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              enable,
    input  logic            [CFG.num_ant-1:0] ant_mask,
    input  logic                              rearm,
    input  logic            [     PIDX_W-1:0] rearm_pidx,
    input  logic            [CFG.num_ant-1:0] ant_valid,
    input  ck_sample_pair_t                   ant_data      [CFG.num_ant],
    output logic                              smp_valid,
    output logic            [     PIDX_W-1:0] smp_pidx,
    output ck_sample_pair_t                   smp_data      [CFG.num_ant],
    output logic                              valid_mismatch,
    output logic            [CFG.num_ant-1:0] sat_strobe
);

  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam logic [PIDX_W-1:0] SWITCH_LEAD = PIDX_W'(2);
  localparam logic signed [SAMPLE_W-1:0] FULL_SCALE_LOW = -(2 ** (SAMPLE_W - 1));
  localparam logic signed [SAMPLE_W-1:0] FULL_SCALE_HIGH = 2 ** (SAMPLE_W - 1) - 1;

  logic enable_q;
  logic [NUM_ANT-1:0] mask_q;
  logic [NUM_ANT-1:0] valid_q;
  ck_sample_pair_t data_q[NUM_ANT];

  logic [NUM_ANT-1:0] enabled_valid;
  logic any_enabled;
  logic all_valid;
  logic any_valid;
  logic sample_cycle;
  logic mismatch;
  logic [NUM_ANT-1:0] at_full_scale;
  logic [PIDX_W-1:0] pidx_q;
  logic hold_q;
  logic [NUM_ANT-1:0] held_mask_q;
  logic [PIDX_W-1:0] switch_pidx_q;
  logic holding;
  logic [NUM_ANT-1:0] use_mask;

  // Test one component against both full-scale codes
  function automatic logic is_full_scale(input logic signed [SAMPLE_W-1:0] value);
    return value == FULL_SCALE_LOW || value == FULL_SCALE_HIGH;
  endfunction

  // Register the ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      mask_q   <= '0;
      valid_q  <= '0;
    end else begin
      enable_q <= enable;
      mask_q   <= ant_mask;
      valid_q  <= ant_valid;
    end
  end

  always_ff @(posedge clk) begin
    data_q <= ant_data;
  end

  // Keep the last mask for the pairs before the switch pair
  // The sequencer hands over the next packet's mask in the re-arm cycle, and input gaps decide
  // how many of the pairs up to rearm_pidx + 1 have entered by then. Every pair before
  // rearm_pidx + 2 keeps the last mask, so the gaps never move the switch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      held_mask_q <= '0;
      switch_pidx_q <= '0;
    end else if (rearm) begin
      hold_q <= enable_q;
      held_mask_q <= use_mask;
      switch_pidx_q <= rearm_pidx + SWITCH_LEAD;
    end else if (!enable_q || !holding) begin
      hold_q <= 1'b0;
    end
  end

  assign holding = hold_q && pidx_q != switch_pidx_q;
  assign use_mask = holding ? held_mask_q : mask_q;

  // Decide the sample cycle
  assign enabled_valid = valid_q & use_mask;
  assign any_enabled = |use_mask;
  assign all_valid = enabled_valid == use_mask;
  assign any_valid = |enabled_valid;
  assign sample_cycle = enable_q && any_enabled && all_valid;
  assign mismatch = enable_q && any_valid && !all_valid;

  // Find full-scale samples per antenna
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_full_scale
    assign at_full_scale[a] = is_full_scale(
        data_q[a][0].re
    ) || is_full_scale(
        data_q[a][0].im
    ) || is_full_scale(
        data_q[a][1].re
    ) || is_full_scale(
        data_q[a][1].im
    );
  end

  // Register the stream and strobes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_valid <= 1'b0;
      pidx_q <= '0;
      valid_mismatch <= 1'b0;
      sat_strobe <= '0;
    end else begin
      smp_valid <= sample_cycle;
      valid_mismatch <= mismatch;
      sat_strobe <= sample_cycle ? at_full_scale & use_mask : '0;
      if (sample_cycle) begin
        pidx_q <= pidx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    smp_pidx <= pidx_q;
  end

  // Zero the masked antennas
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_data
    always_ff @(posedge clk) begin
      smp_data[a] <= use_mask[a] ? data_q[a] : ck_sample_pair_t'('0);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  property p_no_sample_when_disabled;
    @(posedge clk) disable iff (!rst_n) !enable_q |=> !smp_valid;
  endproperty
  assert property (p_no_sample_when_disabled)
  else $error("ck_input: sample cycle while disabled");

  property p_pidx_advances;
    @(posedge clk) disable iff (!rst_n) smp_valid |-> pidx_q == smp_pidx + 1'b1;
  endproperty
  assert property (p_pidx_advances)
  else $error("ck_input: pair counter did not advance after a sample cycle");

  property p_mismatch_not_sample;
    @(posedge clk) disable iff (!rst_n) valid_mismatch |-> !smp_valid;
  endproperty
  assert property (p_mismatch_not_sample)
  else $error("ck_input: a valid disagreement was taken as a sample cycle");

  logic [PIDX_W-1:0] switch_ahead;

  assign switch_ahead = switch_pidx_q - pidx_q;

  property p_switch_not_passed;
    @(posedge clk) disable iff (!rst_n) hold_q |-> !switch_ahead[PIDX_W-1];
  endproperty
  assert property (p_switch_not_passed)
  else $error("ck_input: the pair count passed the mask switch pair");

  property p_saturation_in_sample;
    @(posedge clk) disable iff (!rst_n) |sat_strobe |-> smp_valid;
  endproperty
  assert property (p_saturation_in_sample)
  else $error("ck_input: saturation strobe outside a sample cycle");
`endif

endmodule
