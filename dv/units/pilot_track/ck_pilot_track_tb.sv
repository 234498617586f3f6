// Pilot tracker unit test harness

`ifndef CK_TRACK_TB_NUM_ANT
`define CK_TRACK_TB_NUM_ANT 4
`endif

module ck_pilot_track_tb
  import ck_pkg::*;
#(
    parameter int unsigned NUM_ANT = `CK_TRACK_TB_NUM_ANT
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [                     3:0] ant_mask,
    input  logic                            cp_long,
    input  logic [                    17:0] track_par,
    input  logic [NUM_PILOTS*BIN_IDX_W-1:0] table_bins,
    input  logic [        NUM_PILOTS*2-1:0] table_qpsk,
    input  logic                            pil_valid,
    input  logic [         PILOT_IDX_W-1:0] pil_index,
    input  logic [          NUM_ANT*32-1:0] pil_data_flat,
    input  logic [     $bits(ck_tag_t)-1:0] pil_tag_flat,
    input  logic                            pilh_valid,
    input  logic [         PILOT_IDX_W-1:0] pilh_index,
    input  logic [          NUM_ANT*32-1:0] pilh_data_flat,
    input  logic                            chest_corr_valid,
    input  logic                            chest_corr_pkt,
    input  logic [               NCO_W-1:0] chest_corr_delta,
    output logic                            trk_valid,
    output logic [     $bits(ck_tag_t)-1:0] trk_tag_flat,
    output logic [             ANGLE_W-1:0] trk_phase,
    output logic [                    15:0] trk_slope,
    output logic                            corr_valid,
    output logic                            corr_pkt,
    output logic [               NCO_W-1:0] corr_delta,
    output logic                            slip_valid,
    output logic                            slip_pkt,
    output logic                            slip_late,
    output logic                            norm_ready
);

  localparam ck_cfg_t CFG = '{num_ant: NUM_ANT};

  ck_ctx_slots_t ctx_slots;
  ck_pilot_table_t pilot_table;
  ck_bin_t pil_data[NUM_ANT];
  ck_chan_t pilh_data[NUM_ANT];
  ck_tag_t pil_tag;
  ck_tag_t trk_tag;
  ck_nco_corr_t chest_corr;
  ck_nco_corr_t corr;
  ck_slip_req_t slip;
  logic signed [15:0] trk_slope_signed;

  // Unpack the flat test ports
  always_comb begin
    ctx_slots = '0;
    for (int unsigned p = 0; p < 2; p++) begin
      ctx_slots[p].cp_long = cp_long;
      ctx_slots[p].ant_mask = ant_mask;
      ctx_slots[p].track = track_par;
    end
    for (int unsigned j = 0; j < NUM_PILOTS; j++) begin
      pilot_table[j].bin  = table_bins[j*BIN_IDX_W+:BIN_IDX_W];
      pilot_table[j].qpsk = table_qpsk[j*2+:2];
    end
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      pil_data[a]  = pil_data_flat[a*32+:32];
      pilh_data[a] = pilh_data_flat[a*32+:32];
    end
    pil_tag = pil_tag_flat;
    chest_corr.pkt = chest_corr_pkt;
    chest_corr.delta = chest_corr_delta;
  end

  ck_pilot_track #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_slots       (ctx_slots),
      .pilot_table     (pilot_table),
      .pil_valid       (pil_valid),
      .pil_index       (pil_index),
      .pil_data        (pil_data),
      .pil_tag         (pil_tag),
      .pilh_valid      (pilh_valid),
      .pilh_index      (pilh_index),
      .pilh_data       (pilh_data),
      .chest_corr_valid(chest_corr_valid),
      .chest_corr      (chest_corr),
      .trk_valid       (trk_valid),
      .trk_tag         (trk_tag),
      .trk_phase       (trk_phase),
      .trk_slope       (trk_slope_signed),
      .corr_valid      (corr_valid),
      .corr            (corr),
      .slip_valid      (slip_valid),
      .slip            (slip),
      .norm_ready      (norm_ready)
  );

  assign trk_tag_flat = trk_tag;
  assign trk_slope = trk_slope_signed;
  assign corr_pkt = corr.pkt;
  assign corr_delta = corr.delta;
  assign slip_pkt = slip.pkt;
  assign slip_late = slip.late;

endmodule
