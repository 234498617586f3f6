// Channel estimator

module ck_chest
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD,
    parameter type bin_t = ck_bin_t,
    parameter type chan_t = ck_chan_t,
    parameter type tag_t = ck_tag_t,
    parameter type corr_t = ck_nco_corr_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  ck_ctx_slots_t                      ctx_slots,
    input  ck_long_qpsk_t                      long_qpsk,
    input  ck_pilot_mask_t                     pilot_mask,
    input  ck_pilot_table_t                    pilot_table,
    input  logic                               sym_ready,
    input  logic                               sym_slot,
    input  tag_t                               sym_tag,
    output logic                               ce_rd_en,
    output logic                               ce_rd_slot,
    output logic            [  PAIR_IDX_W-1:0] ce_rd_pair,
    input  bin_t            [             1:0] ce_rd_data [CFG.num_ant],
    output logic                               corr_valid,
    output corr_t                              corr,
    output logic                               chest_done,
    output logic                               chest_pkt,
    output logic            [SMOOTH_SET_W-1:0] chest_set,
    output logic                               pilh_valid,
    output logic            [ PILOT_IDX_W-1:0] pilh_index,
    output chan_t                              pilh_data  [CFG.num_ant],
    input  logic                               ch_rd_en,
    input  logic            [  PAIR_IDX_W-1:0] ch_rd_pair,
    output chan_t           [             1:0] ch_rd_data [CFG.num_ant]
);

  localparam int unsigned NUM_ANT = CFG.num_ant;

  // Pass geometry
  localparam int unsigned PASS_PAIRS = USED_HALF + 1;
  localparam int unsigned COUNT_W = $clog2(PASS_PAIRS);
  localparam int unsigned FIRST_PAIR = PAIRS_PER_SYMBOL - USED_HALF / 2;
  localparam int unsigned SIGNED_BIN_W = BIN_IDX_W + 1;
  localparam int unsigned HALF_W = $clog2(SMOOTH_HALF + 1);
  localparam logic signed [SIGNED_BIN_W-1:0] EDGE_BIN = SIGNED_BIN_W'(USED_HALF);
  localparam logic signed [SIGNED_BIN_W-1:0] ONE_BIN = SIGNED_BIN_W'(1);
  localparam logic signed [SIGNED_BIN_W-1:0] WIDEST_HALF = SIGNED_BIN_W'(SMOOTH_HALF);

  // Pipeline stages, counted from the read request
  localparam int unsigned STAGE_BIN = 2;
  localparam int unsigned STAGE_EST = 4;
  localparam int unsigned STAGE_WINDOW = 7;
  localparam int unsigned STAGE_TERM_GATE = 8;
  localparam int unsigned STAGE_SUM_DONE = 13;
  localparam int unsigned STAGE_COEF = 13;
  localparam int unsigned STAGE_SPREAD_DONE = 15;
  localparam int unsigned STAGE_BACK = 18;
  localparam int unsigned STAGE_FINAL = 22;
  localparam int unsigned NUM_STAGES = STAGE_FINAL + 1;
  localparam int unsigned BACK_DELAY = STAGE_BACK - STAGE_EST;

  // Phase sums
  localparam int unsigned TERM_W = 22;
  localparam int unsigned LANE_SUM_W = TERM_W + 1;
  localparam int unsigned ANT_SUM_W = LANE_SUM_W + 2;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned HALF_ACC_W = ACC_W / 2;
  localparam int unsigned SPREAD_W = 33;

  // Frequency correction
  localparam int unsigned FREQ_SCALE_W = 16;
  localparam int unsigned FREQ_SHIFT = 8;
  localparam logic signed [FREQ_SCALE_W-1:0] FREQ_SCALE_CP_SHORT = 16'sd29127;
  localparam logic signed [FREQ_SCALE_W-1:0] FREQ_SCALE_CP_LONG = 16'sd26214;
  localparam int unsigned FREQ_PROD_W = ANGLE_W + FREQ_SCALE_W;
  localparam logic [FREQ_PROD_W-1:0] FREQ_ROUND = FREQ_PROD_W'(1) << (FREQ_SHIFT - 1);
  localparam int unsigned FREQ_LATENCY = 3;  // stages of ck_chest_dot


  typedef enum logic [2:0] {
    ST_IDLE     = 3'd0,
    ST_LS1      = 3'd1,
    ST_SLOPE    = 3'd2,
    ST_WAIT_LS2 = 3'd3,
    ST_LS2      = 3'd4,
    ST_FREQ     = 3'd5
  } state_e;

  typedef struct packed {
    logic [PAIR_IDX_W-1:0]       pair;
    logic [1:0]                  used;
    logic [1:0]                  adjacent;
    logic [1:0][HALF_W-1:0]      half;
    logic [1:0]                  tail_down;
    logic [1:0]                  apart;
    logic [1:0][1:0]             flip;
    logic [1:0]                  pilot;
    logic [1:0][PILOT_IDX_W-1:0] pilot_index;
  } pair_info_t;

  typedef struct packed {
    logic [PILOT_IDX_W-1:0] index;
    chan_t [NUM_ANT-1:0]    data;
  } pilot_item_t;

  typedef logic signed [ANGLE_W-1:0] cos_pair_t[2];

  // Control
  state_e state;
  logic pass_ls2;
  logic pass_pkt;
  logic pass_slot;
  logic start_ls1;
  logic ls2_arrives;
  logic start_ls2;
  ck_ctx_t ctx;

  // Read stream
  logic req_valid;
  logic [COUNT_W-1:0] req_count;
  logic [PAIR_IDX_W-1:0] req_pair;
  logic signed [SIGNED_BIN_W-1:0] req_bin;
  pair_info_t req_info;
  logic [NUM_STAGES-1:0] stage_valid;
  logic [NUM_STAGES-1:0] stage_last;
  pair_info_t info_q[1:NUM_STAGES-1];

  // Slope rotation
  logic [ANGLE_W-1:0] alpha;
  logic [ANGLE_W-1:0] phase_start;
  logic [ANGLE_W-1:0] phase_q[2];
  logic signed [ANGLE_W-1:0] rot_cos[2];
  logic signed [ANGLE_W-1:0] rot_sin[2];
  cos_pair_t back_cos_q[BACK_DELAY];
  cos_pair_t back_sin_q[BACK_DELAY];
  logic signed [SMOOTH_TAP_W-1:0] coef_q[2][SMOOTH_HALF+1];
  logic [SMOOTH_HALF-1:0] keep_low_q[2];
  logic [SMOOTH_HALF-1:0] keep_high_q[2];

  // Smoothing set choice
  logic [1:0] near_valid;
  logic [1:0] far_valid;
  logic signed [SPREAD_W-1:0] near_re[NUM_ANT][2];
  logic signed [SPREAD_W-1:0] near_im[NUM_ANT][2];
  logic signed [SPREAD_W-1:0] far_re[NUM_ANT][2];
  logic signed [SPREAD_W-1:0] far_im[NUM_ANT][2];
  logic choose;
  logic set_valid;
  logic [SMOOTH_SET_W-1:0] set_next;
  logic [SMOOTH_SET_W-1:0] smooth_set;
  logic set_known;

  // Phase sums and angles
  logic [1:0] term_valid;
  logic signed [TERM_W-1:0] term_re[NUM_ANT][2];
  logic signed [TERM_W-1:0] term_im[NUM_ANT][2];
  logic signed [LANE_SUM_W-1:0] lane_sum_re_q[NUM_ANT];
  logic signed [LANE_SUM_W-1:0] lane_sum_im_q[NUM_ANT];
  logic signed [ANT_SUM_W-1:0] ant_sum_re_q;
  logic signed [ANT_SUM_W-1:0] ant_sum_im_q;
  logic signed [ACC_W-1:0] addend_re;
  logic signed [ACC_W-1:0] addend_im;
  logic [HALF_ACC_W:0] acc_low_re;
  logic [HALF_ACC_W:0] acc_low_im;
  logic [HALF_ACC_W-1:0] acc_high_re;
  logic [HALF_ACC_W-1:0] acc_high_im;
  logic signed [ACC_W-1:0] acc_re;
  logic signed [ACC_W-1:0] acc_im;
  logic angle_start;
  logic angle_valid;
  logic signed [ANGLE_W-1:0] angle;
  logic signed [FREQ_SCALE_W-1:0] freq_scale;
  logic signed [FREQ_PROD_W-1:0] freq_prod;
  logic [FREQ_LATENCY-1:0] freq_valid_q;

  // Channel SRAM ports and outputs
  logic pass_read;
  logic ram_rd_en;
  logic [PAIR_IDX_W-1:0] ram_rd_addr;
  logic ram_wr_en;
  logic ram_wr_final;
  logic [PAIR_IDX_W-1:0] ram_wr_addr;
  chan_t [1:0] ram_rd_data[NUM_ANT];
  chan_t [1:0] final_pair[NUM_ANT];
  logic ch_read_q;
  logic [1:0] pilot_push;
  pilot_item_t pilot_item[2];
  pilot_item_t pilot_out;

  assign ctx = ctx_slots[pass_pkt];

  // Decode symbol events
  assign start_ls1 = sym_ready && sym_tag.kind == CK_KIND_LS1;
  assign ls2_arrives = sym_ready && sym_tag.kind == CK_KIND_LS2 && sym_tag.pkt == pass_pkt;
  assign start_ls2 = state == ST_WAIT_LS2 && ls2_arrives;

  // Sequence the passes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      pass_ls2 <= 1'b0;
      pass_pkt <= 1'b0;
      pass_slot <= 1'b0;
    end else if (start_ls1) begin
      state <= ST_LS1;
      pass_ls2 <= 1'b0;
      pass_pkt <= sym_tag.pkt;
      pass_slot <= sym_slot;
    end else begin
      case (state)
        ST_IDLE: begin
          state <= ST_IDLE;
        end
        ST_LS1: begin
          if (angle_start) begin
            state <= ST_SLOPE;
          end
        end
        ST_SLOPE: begin
          if (angle_valid) begin
            state <= ST_WAIT_LS2;
          end
        end
        ST_WAIT_LS2: begin
          if (start_ls2) begin
            state <= ST_LS2;
            pass_ls2 <= 1'b1;
            pass_slot <= sym_slot;
          end
        end
        ST_LS2: begin
          if (angle_start) begin
            state <= ST_FREQ;
          end
        end
        ST_FREQ: begin
          if (freq_valid_q[FREQ_LATENCY-1]) begin
            state <= ST_IDLE;
          end
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // Step through the used band, one pair per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_count <= '0;
      req_pair  <= '0;
      req_bin   <= '0;
    end else if (start_ls1 || start_ls2) begin
      req_valid <= 1'b1;
      req_count <= '0;
      req_pair  <= PAIR_IDX_W'(FIRST_PAIR);
      req_bin   <= -EDGE_BIN;
    end else if (req_valid) begin
      req_valid <= req_count != COUNT_W'(PASS_PAIRS - 1);
      req_count <= req_count + COUNT_W'(1'b1);
      req_pair  <= req_pair + PAIR_IDX_W'(1'b1);
      req_bin   <= req_bin + (ONE_BIN <<< 1);
    end
  end

  assign ce_rd_en   = req_valid;
  assign ce_rd_slot = pass_slot;
  assign ce_rd_pair = req_pair;

  // Describe the requested pair
  always_comb begin
    logic signed [SIGNED_BIN_W-1:0] bin;
    logic [BIN_IDX_W-1:0] index;
    req_info.pair = req_pair;
    for (int unsigned e = 0; e < 2; e++) begin
      bin = e == 0 ? req_bin : req_bin + ONE_BIN;
      index = {req_pair, e[0]};
      req_info.used[e] = is_used(bin);
      req_info.half[e] = half_width(bin);
      req_info.tail_down[e] = tail_down(bin);
      req_info.apart[e] = is_used(bin) && is_used(bin - (ONE_BIN <<< 1)) &&
          (bin < 0) == (bin - (ONE_BIN <<< 1) < 0);
      req_info.flip[e] = long_qpsk[index] ^ {2{pass_ls2}};
      req_info.pilot[e] = pilot_mask[index];
      req_info.pilot_index[e] = '0;
      for (int unsigned j = 0; j < NUM_PILOTS; j++) begin
        if (pilot_table[j].bin == index) begin
          req_info.pilot_index[e] = req_info.pilot_index[e] | PILOT_IDX_W'(j);
        end
      end
    end
    req_info.adjacent[0] = req_info.used[0] && req_info.used[1];
    req_info.adjacent[1] = req_info.used[0] && is_used(req_bin - ONE_BIN);
  end

  // Carry the pair through the pipeline
  // Stage 0 is the request itself.
  assign stage_valid[0] = req_valid;
  assign stage_last[0]  = req_valid && req_count == COUNT_W'(PASS_PAIRS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[NUM_STAGES-1:1] <= '0;
      stage_last[NUM_STAGES-1:1]  <= '0;
    end else if (start_ls1) begin
      stage_valid[NUM_STAGES-1:1] <= '0;
      stage_last[NUM_STAGES-1:1]  <= '0;
    end else begin
      stage_valid[NUM_STAGES-1:1] <= stage_valid[NUM_STAGES-2:0];
      stage_last[NUM_STAGES-1:1]  <= stage_last[NUM_STAGES-2:0];
    end
  end

  always_ff @(posedge clk) begin
    info_q[1] <= req_info;
    for (int unsigned s = 2; s < NUM_STAGES; s++) begin
      info_q[s] <= info_q[s-1];
    end
  end

  // Measure or hold the slope
  // With smoothing off the slope is taken as zero, and phase 0 rotates by
  // exactly 2^14, so the final estimate equals the average bit for bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alpha <= '0;
      phase_start <= '0;
    end else if (state == ST_SLOPE && angle_valid) begin
      alpha <= ctx.chest.smooth_en ? $unsigned(angle) : '0;
      phase_start <= ctx.chest.smooth_en ? times_edge($unsigned(angle)) : '0;
    end
  end

  // Hold the phase at the band edge between passes rather than loading it on
  // the LS2 report, which keeps the symbol decode out of the phase adders.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q[0] <= '0;
      phase_q[1] <= '0;
    end else if (req_valid) begin
      phase_q[0] <= phase_q[0] - (alpha << 1);
      phase_q[1] <= phase_q[1] - (alpha << 1);
    end else begin
      phase_q[0] <= phase_start;
      phase_q[1] <= phase_start - alpha;
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_sincos
    ck_sincos u_sincos (
        .clk     (clk),
        .in_phase(phase_q[e]),
        .out_cos (rot_cos[e]),
        .out_sin (rot_sin[e])
    );
  end

  // Hold the rotation until the smoothed pair comes back
  always_ff @(posedge clk) begin
    back_cos_q[0] <= rot_cos;
    back_sin_q[0] <= rot_sin;
    for (int unsigned d = 1; d < BACK_DELAY; d++) begin
      back_cos_q[d] <= back_cos_q[d-1];
      back_sin_q[d] <= back_sin_q[d-1];
    end
  end

  // Pick the taps and the window shape of each lane
  // The window sees the fold one stage before the taps.
  ck_chest_taps #(
      .HALF_W(HALF_W)
  ) u_taps (
      .clk            (clk),
      .rst_n          (rst_n),
      .smooth_en      (ctx.chest.smooth_en),
      .smooth_taps    (ctx.chest.smooth_taps),
      .smooth_set     (smooth_set),
      .coef_used      (info_q[STAGE_COEF-1].used),
      .coef_half      (info_q[STAGE_COEF-1].half),
      .shape_half     (info_q[STAGE_COEF-2].half),
      .shape_tail_down(info_q[STAGE_COEF-2].tail_down),
      .coef           (coef_q),
      .keep_low       (keep_low_q),
      .keep_high      (keep_high_q)
  );

  // Channel SRAM ports
  assign pass_read = req_valid && pass_ls2;
  assign ram_rd_en = pass_read || ch_rd_en;
  assign ram_rd_addr = pass_read ? req_pair : ch_rd_pair;
  assign ram_wr_final = pass_ls2;
  assign ram_wr_en = pass_ls2 ? stage_valid[STAGE_FINAL] : stage_valid[STAGE_EST];
  assign ram_wr_addr = pass_ls2 ? info_q[STAGE_FINAL].pair : info_q[STAGE_EST].pair;

  // Per-antenna datapaths
  // LS1 sums over neighbours inside a half band, LS2 over every used bin.
  assign term_valid = {2{stage_valid[STAGE_TERM_GATE]}}
      & (pass_ls2 ? info_q[STAGE_TERM_GATE].used : info_q[STAGE_TERM_GATE].adjacent);

  // The spread terms come from the LS1 pass alone
  assign near_valid = {2{stage_valid[STAGE_TERM_GATE] && !pass_ls2}}
      & info_q[STAGE_TERM_GATE].adjacent;
  assign far_valid = {2{stage_valid[STAGE_TERM_GATE] && !pass_ls2}} & info_q[STAGE_TERM_GATE].apart;

  for (genvar a = 0; a < NUM_ANT; a++) begin : g_ant
    ck_chest_antenna #(
        .bin_t   (bin_t),
        .chan_t  (chan_t),
        .TERM_W  (TERM_W),
        .SPREAD_W(SPREAD_W)
    ) u_antenna (
        .clk         (clk),
        .rst_n       (rst_n),
        .ls2         (pass_ls2),
        .bin_pair    (ce_rd_data[a]),
        .flip        (info_q[STAGE_BIN].flip),
        .used        (info_q[STAGE_BIN+1].used),
        .term_valid  (term_valid),
        .window_valid(stage_valid[STAGE_WINDOW]),
        .rot_cos     (rot_cos),
        .rot_sin     (rot_sin),
        .back_cos    (back_cos_q[BACK_DELAY-1]),
        .back_sin    (back_sin_q[BACK_DELAY-1]),
        .coef        (coef_q),
        .keep_low    (keep_low_q),
        .keep_high   (keep_high_q),
        .near_valid  (near_valid),
        .far_valid   (far_valid),
        .term_re     (term_re[a]),
        .term_im     (term_im[a]),
        .near_re     (near_re[a]),
        .near_im     (near_im[a]),
        .far_re      (far_re[a]),
        .far_im      (far_im[a]),
        .final_pair  (final_pair[a]),
        .ram_wr_en   (ram_wr_en),
        .ram_wr_final(ram_wr_final),
        .ram_wr_addr (ram_wr_addr),
        .ram_rd_en   (ram_rd_en),
        .ram_rd_addr (ram_rd_addr),
        .ram_rd_data (ram_rd_data[a])
    );
  end

  // Sum the terms of both lanes, then of all antennas
  always_ff @(posedge clk) begin
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      lane_sum_re_q[a] <= LANE_SUM_W'(term_re[a][0]) + LANE_SUM_W'(term_re[a][1]);
      lane_sum_im_q[a] <= LANE_SUM_W'(term_im[a][0]) + LANE_SUM_W'(term_im[a][1]);
    end
  end

  always_ff @(posedge clk) begin
    logic signed [ANT_SUM_W-1:0] total_re;
    logic signed [ANT_SUM_W-1:0] total_im;
    total_re = '0;
    total_im = '0;
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      total_re = total_re + ANT_SUM_W'(lane_sum_re_q[a]);
      total_im = total_im + ANT_SUM_W'(lane_sum_im_q[a]);
    end
    ant_sum_re_q <= total_re;
    ant_sum_im_q <= total_im;
  end

  // Accumulate over the pass in two halves
  // The low half's carry joins the high half one cycle later, and a final
  // stage resolves it, so no add is wider than 17 bits.
  assign addend_re = ACC_W'(ant_sum_re_q);
  assign addend_im = ACC_W'(ant_sum_im_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_low_re  <= '0;
      acc_low_im  <= '0;
      acc_high_re <= '0;
      acc_high_im <= '0;
    end else if (start_ls1 || start_ls2) begin
      acc_low_re  <= '0;
      acc_low_im  <= '0;
      acc_high_re <= '0;
      acc_high_im <= '0;
    end else begin
      acc_low_re <= (HALF_ACC_W + 1)'(acc_low_re[HALF_ACC_W-1:0])
          + (HALF_ACC_W + 1)'(addend_re[HALF_ACC_W-1:0]);
      acc_low_im <= (HALF_ACC_W + 1)'(acc_low_im[HALF_ACC_W-1:0])
          + (HALF_ACC_W + 1)'(addend_im[HALF_ACC_W-1:0]);
      acc_high_re <= acc_high_re + addend_re[ACC_W-1:HALF_ACC_W]
          + HALF_ACC_W'(acc_low_re[HALF_ACC_W]);
      acc_high_im <= acc_high_im + addend_im[ACC_W-1:HALF_ACC_W]
          + HALF_ACC_W'(acc_low_im[HALF_ACC_W]);
    end
  end

  always_ff @(posedge clk) begin
    acc_re <= $signed(
        {acc_high_re + HALF_ACC_W'(acc_low_re[HALF_ACC_W]), acc_low_re[HALF_ACC_W-1:0]}
    );
    acc_im <= $signed(
        {acc_high_im + HALF_ACC_W'(acc_low_im[HALF_ACC_W]), acc_low_im[HALF_ACC_W-1:0]}
    );
  end

  // Measure the spread over the LS1 pass and choose the window set
  assign choose = stage_valid[STAGE_SPREAD_DONE] && stage_last[STAGE_SPREAD_DONE] && !pass_ls2;

  ck_chest_spread #(
      .NUM_ANT (NUM_ANT),
      .SPREAD_W(SPREAD_W)
  ) u_spread (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (start_ls1),
      .near_re  (near_re),
      .near_im  (near_im),
      .far_re   (far_re),
      .far_im   (far_im),
      .choose   (choose),
      .threshold(ctx.chest.smooth_thr),
      .set_valid(set_valid),
      .set      (set_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smooth_set <= '0;
      set_known  <= 1'b0;
    end else if (start_ls1) begin
      set_known <= 1'b0;
    end else if (set_valid && !pass_ls2) begin
      smooth_set <= set_next;
      set_known  <= 1'b1;
    end
  end

  // Take the angle of the finished sum
  assign angle_start = stage_valid[STAGE_SUM_DONE] && stage_last[STAGE_SUM_DONE]
      && (state == ST_LS1 || state == ST_LS2);

  ck_chest_angle #(
      .SUM_W(ACC_W)
  ) u_angle (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (angle_start),
      .sum_re     (acc_re),
      .sum_im     (acc_im),
      .angle_valid(angle_valid),
      .angle      (angle)
  );

  // Scale the rotation per symbol to a phase increment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_valid_q <= '0;
    end else begin
      freq_valid_q <= {freq_valid_q[FREQ_LATENCY-2:0], state == ST_FREQ && angle_valid};
    end
  end

  // The product's rounding constant rides in the sum.
  assign freq_scale = ctx.cp_long ? FREQ_SCALE_CP_LONG : FREQ_SCALE_CP_SHORT;

  ck_chest_dot #(
      .NUM_TERMS(1),
      .A_W      (ANGLE_W),
      .B_W      (FREQ_SCALE_W),
      .SUM_W    (FREQ_PROD_W),
      .ADDEND   (FREQ_ROUND)
  ) u_freq_mul (
      .clk(clk),
      .a  ('{angle}),
      .b  ('{freq_scale}),
      .sum(freq_prod)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid <= 1'b0;
    end else begin
      corr_valid <= freq_valid_q[FREQ_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    corr.pkt   <= pass_pkt;
    corr.delta <= freq_prod >>> FREQ_SHIFT;
  end

  // Report the finished estimate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_done <= 1'b0;
    end else begin
      chest_done <= pass_ls2 && stage_valid[STAGE_FINAL] && stage_last[STAGE_FINAL];
    end
  end

  always_ff @(posedge clk) begin
    chest_pkt <= pass_pkt;
    chest_set <= smooth_set;
  end

  // Copy pilot estimates as they are written
  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      pilot_push[e] = pass_ls2 && stage_valid[STAGE_FINAL] && info_q[STAGE_FINAL].pilot[e];
      pilot_item[e].index = info_q[STAGE_FINAL].pilot_index[e];
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        pilot_item[e].data[a] = final_pair[a][e];
      end
    end
  end

  ck_chest_pilot_queue #(
      .item_t(pilot_item_t)
  ) u_pilot_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pilot_push),
      .push_item (pilot_item),
      .pop_valid (pilh_valid),
      .pop_item  (pilot_out)
  );

  assign pilh_index = pilot_out.index;

  for (genvar a = 0; a < NUM_ANT; a++) begin : g_pilot_data
    assign pilh_data[a] = pilot_out.data[a];
  end

  // Serve the equalizer's channel reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_read_q <= 1'b0;
    end else begin
      ch_read_q <= ch_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (ch_read_q) begin
      ch_rd_data <= ram_rd_data;
    end
  end

  // A bin is used when it lies in either half band
  function automatic logic is_used(input logic signed [SIGNED_BIN_W-1:0] bin);
    return (bin >= -EDGE_BIN && bin <= -ONE_BIN) || (bin >= ONE_BIN && bin <= EDGE_BIN);
  endfunction

  // Widest window that stays inside the bin's own half band
  function automatic logic [HALF_W-1:0] half_width(input logic signed [SIGNED_BIN_W-1:0] bin);
    logic signed [SIGNED_BIN_W-1:0] below;
    logic signed [SIGNED_BIN_W-1:0] above;
    logic signed [SIGNED_BIN_W-1:0] room;
    if (!is_used(bin)) begin
      return '0;
    end
    if (bin < 0) begin
      below = bin + EDGE_BIN;
      above = -ONE_BIN - bin;
    end else begin
      below = bin - ONE_BIN;
      above = EDGE_BIN - bin;
    end
    room = below < above ? below : above;
    return room > WIDEST_HALF ? HALF_W'(SMOOTH_HALF) : HALF_W'($unsigned(room));
  endfunction

  // One-sided part of a cut window points down when the upper cut is nearer
  function automatic logic tail_down(input logic signed [SIGNED_BIN_W-1:0] bin);
    logic signed [SIGNED_BIN_W-1:0] below;
    logic signed [SIGNED_BIN_W-1:0] above;
    if (bin < 0) begin
      below = bin + EDGE_BIN;
      above = -ONE_BIN - bin;
    end else begin
      below = bin - ONE_BIN;
      above = EDGE_BIN - bin;
    end
    return above < below;
  endfunction

  // Phase of the lowest used bin, 200 alpha, from shifts
  function automatic logic [ANGLE_W-1:0] times_edge(input logic [ANGLE_W-1:0] step);
    return (step << 7) + (step << 6) + (step << 3);
  endfunction

  // Symbol reports and settings are known when used
  assert property (@(posedge clk) disable iff (!rst_n) sym_ready |-> !$isunknown(sym_tag))
  else $error("ck_chest: unknown symbol tag");

  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !$isunknown(ctx))
  else $error("ck_chest: unknown packet settings");

  // The equalizer never reads while a pass reads or writes the SRAM
  assert property (@(posedge clk) disable iff (!rst_n) ch_rd_en |-> !pass_read)
  else $error("ck_chest: channel read during the LS2 pass");

  assert property (@(posedge clk) disable iff (!rst_n)
      ram_rd_en && ram_wr_en |-> ram_rd_addr != ram_wr_addr)
  else $error("ck_chest: channel word read while it is written");

  // Only the sets that exist are chosen
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |-> 32'(set_next) < SMOOTH_SETS)
  else $error("ck_chest: smoothing set out of range");

  // The set is chosen before the LS2 pass smooths
  assert property (@(posedge clk) disable iff (!rst_n) start_ls2 |-> set_known)
  else $error("ck_chest: LS2 before the smoothing set is chosen");

  // The slope is ready before LS2 arrives, which the FFT's 256-cycle symbols guarantee
  assert property (@(posedge clk) disable iff (!rst_n)
      ls2_arrives |-> state != ST_LS1 && state != ST_SLOPE)
  else $error("ck_chest: LS2 before the slope of LS1 is known");

  // A pass ends before the next symbol of its packet arrives
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_ready && sym_tag.kind == CK_KIND_DATA && sym_tag.pkt == pass_pkt
      |-> state == ST_IDLE || state == ST_FREQ)
  else $error("ck_chest: data symbol before the estimate is final");

  // Requests stay inside the used band
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_pair >= PAIR_IDX_W'(FIRST_PAIR) || req_pair <= PAIR_IDX_W'(USED_HALF / 2))
  else $error("ck_chest: request outside the used band");

endmodule
