// OFDM receive engine top level

module ck_ofdm_rx
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD,
    parameter type apb_req_t = ck_apb_req_t,
    parameter type apb_rsp_t = ck_apb_rsp_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic            [       CFG.num_ant-1:0] ant_valid,
    input  ck_sample_pair_t [       CFG.num_ant-1:0] ant_data,
    output logic                                     m_axis_tvalid,
    input  logic                                     m_axis_tready,
    output logic            [2*$bits(ck_lane_t)-1:0] m_axis_tdata,
    output logic                                     m_axis_tlast,
    output logic            [                   2:0] m_axis_tuser,
    input  logic                                     psel,
    input  logic                                     penable,
    input  logic                                     pwrite,
    input  logic            [        APB_ADDR_W-1:0] paddr,
    input  logic            [        APB_DATA_W-1:0] pwdata,
    input  logic            [      APB_DATA_W/8-1:0] pstrb,
    input  logic            [                   2:0] pprot,
    output logic                                     pready,
    output logic            [        APB_DATA_W-1:0] prdata,
    output logic                                     pslverr,
    output logic                                     agc_freeze,
    output logic                                     agc_release,
    output logic                                     irq
);

  localparam int unsigned NUM_ANT = CFG.num_ant;

  // Register interface
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  ck_status_t status;
  logic enable;
  ck_ctx_t ctx_next;
  ck_det_par_t det_par;
  ck_short_coef_t short_coef;
  ck_long_coef_t long_coef;
  ck_long_qpsk_t long_qpsk;
  ck_pilot_table_t pilot_table;
  ck_pilot_mask_t pilot_mask;

  // Input stage
  ck_sample_pair_t ant_samples[NUM_ANT];
  logic smp_valid;
  logic [PIDX_W-1:0] smp_pidx;
  ck_sample_pair_t smp_data[NUM_ANT];
  logic valid_mismatch;
  logic [NUM_ANT-1:0] sat_strobe;

  // Sequencer
  ck_ctx_slots_t ctx_slots;
  logic cur_pkt;
  logic arm;
  logic rearm;
  logic [PIDX_W-1:0] rearm_pidx;
  logic seq_abort;
  logic seq_freeze;
  logic seq_release;
  logic [MAX_ANT-1:0] active_mask;
  logic [2:0] seq_state;
  logic seq_detect;
  logic seq_false_trig;
  logic seq_sync_fail;

  // Drain after a disable
  logic enable_q;
  logic [DRAIN_W-1:0] drain_left_q;
  logic drain_start;
  logic draining;
  logic seq_enable;

  // Detector
  logic det_freeze;
  logic [SIDX_W-1:0] det_trig_sidx;
  logic det_false_trig;
  logic acq_valid;
  logic signed [ANGLE_W-1:0] acq_angle;
  logic signed [NCO_W-1:0] acq_incr;
  logic fall_valid;
  logic [SIDX_W-1:0] fall_sidx;

  // Derotator
  logic [1:0] corr_valid;
  ck_nco_corr_t corr[2];
  logic rot_valid;
  logic [PIDX_W-1:0] rot_pidx;
  ck_derot_pair_t rot_data[NUM_ANT];
  ck_derot_pair_t [NUM_ANT-1:0] rot_data_packed;
  logic [1:0][VER_W-1:0] rot_ver;
  logic [PIDX_W-1:0] acq_origin;

  // Fine timing
  logic dec_valid;
  logic dec_ok;
  logic [2:0] dec_reason;
  logic [SIDX_W-1:0] dec_start_sidx;
  logic [SIDX_W-1:0] dec_estimate;
  logic [SIDX_W-1:0] dec_theta1;
  logic [SIDX_W-1:0] dec_theta2;
  logic [SIDX_W-1:0] dec_p1;

  // Alignment buffer and framer
  logic slip_valid;
  ck_slip_req_t slip_req;
  logic slip_ack;
  ck_slip_req_t slip_ack_req;
  logic [SYM_CNT_W:0] slip_win;
  logic [SYM_CNT_W:0] slip_ack_win;
  logic [SYM_CNT_W:0] corr_win[2];
  logic [SYM_CNT_W:0] track_win_q;
  logic [PIDX_W-1:0] buf_wr_next_pidx;
  logic buf_rd_en;
  logic [PIDX_W-1:0] buf_rd_pidx;
  ck_derot_pair_t [NUM_ANT-1:0] buf_rd_data;
  logic [1:0][VER_W-1:0] buf_rd_ver;
  logic buf_keep_valid;
  logic [PIDX_W-1:0] buf_keep_pidx;
  logic win_valid;
  logic win_first;
  ck_derot_pair_t [NUM_ANT-1:0] win_data;
  ck_tag_t win_tag;
  logic pkt_done;
  logic pkt_done_pkt;
  logic [1:0] cut;
  logic [1:0][SYM_CNT_W-1:0] cut_data;

  // FFT
  logic [NUM_ANT-1:0] fft_valid;
  logic [NUM_ANT-1:0] fft_first;
  logic [NUM_ANT-1:0] fft_last;
  logic [NUM_ANT-1:0][PAIR_IDX_W-1:0] fft_k;
  ck_bin_t [1:0] fft_data[NUM_ANT];
  ck_tag_t [NUM_ANT-1:0] fft_tag;
  logic [NUM_ANT-1:0][EXP_W-1:0] fft_exp;
  logic [NUM_ANT-1:0] fft_ovf;

  // Bin store
  logic sym_ready;
  logic sym_slot;
  ck_tag_t sym_tag;
  logic [EXP_W-1:0] sym_exp;
  logic sym_ovf;
  logic pil_valid;
  logic [PILOT_IDX_W-1:0] pil_index;
  ck_bin_t pil_data[NUM_ANT];
  ck_tag_t pil_tag;
  logic ce_rd_en;
  logic ce_rd_slot;
  logic [PAIR_IDX_W-1:0] ce_rd_pair;
  ck_bin_t [1:0] ce_rd_data[NUM_ANT];
  logic eq_rd_en;
  logic eq_rd_slot;
  logic [PAIR_IDX_W-1:0] eq_rd_pair;
  ck_bin_t [1:0] eq_rd_data[NUM_ANT];
  ck_bin_pair_t eq_rd_pairs[NUM_ANT];

  // Channel estimator
  logic chest_done;
  logic chest_pkt;
  logic [SMOOTH_SET_W-1:0] chest_set;
  logic pilh_valid;
  logic [PILOT_IDX_W-1:0] pilh_index;
  ck_chan_t pilh_data[NUM_ANT];
  logic ch_rd_en;
  logic [PAIR_IDX_W-1:0] ch_rd_pair;
  ck_chan_t [1:0] ch_rd_data[NUM_ANT];
  ck_chan_pair_t ch_rd_pairs[NUM_ANT];

  // Pilot tracker
  logic trk_valid;
  ck_tag_t trk_tag;
  logic [ANGLE_W-1:0] trk_phase;
  logic signed [SLOPE_W-1:0] trk_slope;
  logic norm_ready;

  // Equalizer and symbol buffer
  logic beat_valid;
  ck_axis_beat_t beat;
  logic beat_pkt;
  logic out_drop;
  logic out_early_end_lost;

  // Cut packet end
  logic cut_end;
  logic [1:0] cut_lost;
  logic out_enable;

  // Gather the APB request
  always_comb begin
    apb_req = '0;
    apb_req.psel = psel;
    apb_req.penable = penable;
    apb_req.pwrite = pwrite;
    apb_req.paddr = paddr;
    apb_req.pwdata = pwdata;
    apb_req.pstrb = pstrb;
    apb_req.pprot = pprot;
  end

  assign pready  = apb_rsp.pready;
  assign prdata  = apb_rsp.prdata;
  assign pslverr = apb_rsp.pslverr;

  ck_regs #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_req    (apb_req),
      .apb_rsp    (apb_rsp),
      .status     (status),
      .draining   (draining),
      .enable     (enable),
      .ctx_next   (ctx_next),
      .det_par    (det_par),
      .short_coef (short_coef),
      .long_coef  (long_coef),
      .long_qpsk  (long_qpsk),
      .pilot_table(pilot_table),
      .pilot_mask (pilot_mask),
      .irq        (irq)
  );

  // Unpack the antenna ports
  for (genvar antenna = 0; antenna < NUM_ANT; antenna++) begin : g_ant_unpack
    assign ant_samples[antenna] = ant_data[antenna];
    assign rot_data_packed[antenna] = rot_data[antenna];
    assign eq_rd_pairs[antenna] = eq_rd_data[antenna];
    assign ch_rd_pairs[antenna] = ch_rd_data[antenna];
  end

  ck_input #(
      .CFG(CFG)
  ) u_input (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .ant_mask      (active_mask[NUM_ANT-1:0]),
      .rearm         (rearm),
      .rearm_pidx    (rearm_pidx),
      .ant_valid     (ant_valid),
      .ant_data      (ant_samples),
      .smp_valid     (smp_valid),
      .smp_pidx      (smp_pidx),
      .smp_data      (smp_data),
      .valid_mismatch(valid_mismatch),
      .sat_strobe    (sat_strobe)
  );

  // Hold the sequencer idle while the units below drain
  assign drain_start = enable_q && !enable;
  assign draining = drain_start || drain_left_q != '0;
  assign seq_enable = enable && !draining;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      drain_left_q <= '0;
    end else begin
      enable_q <= enable;
      if (drain_start) begin
        drain_left_q <= DRAIN_W'(DRAIN_CYCLES - 1);
      end else if (drain_left_q != '0) begin
        drain_left_q <= drain_left_q - DRAIN_W'(1'b1);
      end
    end
  end

  ck_rx_ctrl u_rx_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (seq_enable),
      .ctx_next       (ctx_next),
      .smp_valid      (smp_valid),
      .smp_pidx       (smp_pidx),
      .trigger        (det_freeze),
      .trig_sample    (det_trig_sidx[0]),
      .false_trig     (det_false_trig),
      .fall_valid     (fall_valid),
      .dec_valid      (dec_valid),
      .dec_ok         (dec_ok),
      .dec_start_sidx (dec_start_sidx),
      .dec_theta1     (dec_theta1),
      .dec_p1         (dec_p1),
      .slip_ack       (slip_ack),
      .slip_ack_req   (slip_ack_req),
      .ctx_slots      (ctx_slots),
      .cur_pkt        (cur_pkt),
      .arm            (arm),
      .rearm          (rearm),
      .rearm_pidx     (rearm_pidx),
      .seq_abort      (seq_abort),
      .agc_freeze     (seq_freeze),
      .agc_release    (seq_release),
      .ant_mask       (active_mask),
      .stat_state     (seq_state),
      .stat_detect    (seq_detect),
      .stat_false_trig(seq_false_trig),
      .stat_sync_fail (seq_sync_fail)
  );

  ck_detect #(
      .CFG(CFG)
  ) u_detect (
      .clk       (clk),
      .rst_n     (rst_n),
      .smp_valid (smp_valid),
      .smp_pidx  (smp_pidx),
      .smp_data  (smp_data),
      .arm       (arm),
      .rearm     (rearm),
      .rearm_pidx(rearm_pidx),
      .par       (det_par),
      .short_coef(short_coef),
      .agc_freeze(det_freeze),
      .trig_sidx (det_trig_sidx),
      .false_trig(det_false_trig),
      .acq_valid (acq_valid),
      .acq_angle (acq_angle),
      .acq_incr  (acq_incr),
      .fall_valid(fall_valid),
      .fall_sidx (fall_sidx)
  );

  // Number the windows that corrections and slips were measured on
  // The channel estimator measures on LS2. The pilot tracker's slip comes with trk_valid
  // and its correction four cycles later, so the symbol's window is kept until then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_win_q <= '0;
    end else if (trk_valid) begin
      track_win_q <= slip_win;
    end
  end

  assign slip_win = (SYM_CNT_W + 1)'(trk_tag.index) + (SYM_CNT_W + 1)'(2'd2);
  assign corr_win[0] = (SYM_CNT_W + 1)'(1'b1);
  assign corr_win[1] = track_win_q;

  ck_derotate #(
      .CFG(CFG)
  ) u_derotate (
      .clk            (clk),
      .rst_n          (rst_n),
      .smp_valid      (smp_valid),
      .smp_pidx       (smp_pidx),
      .smp_data       (smp_data),
      .acq_valid      (acq_valid),
      .acq_incr       (acq_incr),
      .plan_valid     (dec_valid && dec_ok),
      .plan_start_sidx(dec_start_sidx),
      .plan_pkt       (cur_pkt),
      .ctx_slots      (ctx_slots),
      .corr_valid     (corr_valid),
      .corr           (corr),
      .corr_win       (corr_win),
      .slip_valid     (slip_ack),
      .slip_pkt       (slip_ack_req.pkt),
      .slip_late      (slip_ack_req.late),
      .slip_win       (slip_ack_win),
      .seq_abort      (seq_abort),
      .rot_valid      (rot_valid),
      .rot_pidx       (rot_pidx),
      .rot_data       (rot_data),
      .rot_ver        (rot_ver),
      .acq_origin     (acq_origin)
  );

  ck_timing #(
      .CFG(CFG)
  ) u_timing (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_slots     (ctx_slots),
      .pkt           (cur_pkt),
      .long_coef     (long_coef),
      .fall_valid    (fall_valid),
      .fall_sidx     (fall_sidx),
      .acq_origin    (acq_origin),
      .rot_valid     (rot_valid),
      .rot_pidx      (rot_pidx),
      .rot_data      (rot_data),
      .search_abort  (seq_abort),
      .dec_valid     (dec_valid),
      .dec_ok        (dec_ok),
      .dec_reason    (dec_reason),
      .dec_start_sidx(dec_start_sidx),
      .dec_estimate  (dec_estimate),
      .dec_theta1    (dec_theta1),
      .dec_theta2    (dec_theta2),
      .dec_p1        (dec_p1)
  );

  ck_align_buffer #(
      .CFG(CFG)
  ) u_align_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .rot_valid   (rot_valid),
      .rot_pidx    (rot_pidx),
      .rot_data    (rot_data_packed),
      .rot_ver     (rot_ver),
      .rd_en       (buf_rd_en),
      .rd_pidx     (buf_rd_pidx),
      .rd_data     (buf_rd_data),
      .rd_ver      (buf_rd_ver),
      .wr_next_pidx(buf_wr_next_pidx),
      .keep_valid  (buf_keep_valid),
      .keep_pidx   (buf_keep_pidx)
  );

  ck_framer #(
      .CFG(CFG)
  ) u_framer (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_slots       (ctx_slots),
      .seq_abort       (seq_abort),
      .dec_valid       (dec_valid),
      .dec_ok          (dec_ok),
      .dec_pkt         (cur_pkt),
      .dec_start_sidx  (dec_start_sidx),
      .slip_valid      (slip_valid),
      .slip_req        (slip_req),
      .slip_win        (slip_win),
      .slip_ack        (slip_ack),
      .slip_ack_req    (slip_ack_req),
      .slip_ack_win    (slip_ack_win),
      .buf_wr_next_pidx(buf_wr_next_pidx),
      .buf_rd_en       (buf_rd_en),
      .buf_rd_pidx     (buf_rd_pidx),
      .buf_rd_data     (buf_rd_data),
      .buf_rd_ver      (buf_rd_ver),
      .buf_keep_valid  (buf_keep_valid),
      .buf_keep_pidx   (buf_keep_pidx),
      .win_valid       (win_valid),
      .win_first       (win_first),
      .win_data        (win_data),
      .win_tag         (win_tag),
      .pkt_done        (pkt_done),
      .pkt_done_pkt    (pkt_done_pkt),
      .cut             (cut),
      .cut_data        (cut_data)
  );

  // Transform every antenna
  for (genvar antenna = 0; antenna < NUM_ANT; antenna++) begin : g_fft
    ck_bin_pair_t antenna_bins;

    ck_fft #(
        .CFG(CFG)
    ) u_fft (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (win_valid),
        .in_first (win_first),
        .in_data  (win_data[antenna]),
        .in_tag   (win_tag),
        .ctx_slots(ctx_slots),
        .fft_valid(fft_valid[antenna]),
        .fft_first(fft_first[antenna]),
        .fft_last (fft_last[antenna]),
        .fft_k    (fft_k[antenna]),
        .fft_data (antenna_bins),
        .fft_tag  (fft_tag[antenna]),
        .fft_exp  (fft_exp[antenna]),
        .fft_ovf  (fft_ovf[antenna])
    );

    assign fft_data[antenna] = antenna_bins;
  end

  ck_bin_store #(
      .CFG(CFG)
  ) u_bin_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .fft_valid  (fft_valid[0]),
      .fft_first  (fft_first[0]),
      .fft_last   (fft_last[0]),
      .fft_k      (fft_k[0]),
      .fft_data   (fft_data),
      .fft_tag    (fft_tag[0]),
      .fft_exp    (fft_exp[0]),
      .fft_ovf    (|fft_ovf),
      .pilot_mask (pilot_mask),
      .pilot_table(pilot_table),
      .sym_ready  (sym_ready),
      .sym_slot   (sym_slot),
      .sym_tag    (sym_tag),
      .sym_exp    (sym_exp),
      .sym_ovf    (sym_ovf),
      .pil_valid  (pil_valid),
      .pil_index  (pil_index),
      .pil_data   (pil_data),
      .pil_tag    (pil_tag),
      .ce_rd_en   (ce_rd_en),
      .ce_rd_slot (ce_rd_slot),
      .ce_rd_pair (ce_rd_pair),
      .ce_rd_data (ce_rd_data),
      .eq_rd_en   (eq_rd_en),
      .eq_rd_slot (eq_rd_slot),
      .eq_rd_pair (eq_rd_pair),
      .eq_rd_data (eq_rd_data)
  );

  ck_chest #(
      .CFG(CFG)
  ) u_chest (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx_slots  (ctx_slots),
      .long_qpsk  (long_qpsk),
      .pilot_mask (pilot_mask),
      .pilot_table(pilot_table),
      .sym_ready  (sym_ready),
      .sym_slot   (sym_slot),
      .sym_tag    (sym_tag),
      .ce_rd_en   (ce_rd_en),
      .ce_rd_slot (ce_rd_slot),
      .ce_rd_pair (ce_rd_pair),
      .ce_rd_data (ce_rd_data),
      .corr_valid (corr_valid[0]),
      .corr       (corr[0]),
      .chest_done (chest_done),
      .chest_pkt  (chest_pkt),
      .chest_set  (chest_set),
      .pilh_valid (pilh_valid),
      .pilh_index (pilh_index),
      .pilh_data  (pilh_data),
      .ch_rd_en   (ch_rd_en),
      .ch_rd_pair (ch_rd_pair),
      .ch_rd_data (ch_rd_data)
  );

  ck_pilot_track #(
      .CFG(CFG)
  ) u_pilot_track (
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
      .chest_corr_valid(corr_valid[0]),
      .chest_corr      (corr[0]),
      .trk_valid       (trk_valid),
      .trk_tag         (trk_tag),
      .trk_phase       (trk_phase),
      .trk_slope       (trk_slope),
      .corr_valid      (corr_valid[1]),
      .corr            (corr[1]),
      .slip_valid      (slip_valid),
      .slip            (slip_req),
      .norm_ready      (norm_ready)
  );

  ck_equalize #(
      .CFG(CFG)
  ) u_equalize (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctx_slots (ctx_slots),
      .pilot_mask(pilot_mask),
      .sym_ready (sym_ready),
      .sym_slot  (sym_slot),
      .sym_tag   (sym_tag),
      .sym_exp   (sym_exp),
      .trk_valid (trk_valid),
      .trk_tag   (trk_tag),
      .trk_phase (trk_phase),
      .trk_slope (trk_slope),
      .eq_rd_en  (eq_rd_en),
      .eq_rd_slot(eq_rd_slot),
      .eq_rd_pair(eq_rd_pair),
      .eq_rd_data(eq_rd_pairs),
      .ch_rd_en  (ch_rd_en),
      .ch_rd_pair(ch_rd_pair),
      .ch_rd_data(ch_rd_pairs),
      .beat_valid(beat_valid),
      .beat      (beat),
      .beat_pkt  (beat_pkt)
  );

  ck_cut_end u_cut_end (
      .clk       (clk),
      .rst_n     (rst_n),
      .seq_abort (seq_abort),
      .cut       (cut),
      .cut_data  (cut_data),
      .beat_valid(beat_valid && !draining),
      .beat_first(beat.user.pkt_first),
      .beat_last (beat.last),
      .beat_pkt  (beat_pkt),
      .end_now   (cut_end),
      .lost      (cut_lost)
  );

  // End a cut packet at the symbol buffer as a disable of one cycle does
  assign out_enable = enable && !cut_end && !draining;

  ck_out_buffer #(
      .CFG(CFG)
  ) u_out_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (out_enable),
      .beat_valid    (beat_valid),
      .beat          (beat),
      .beat_pkt      (beat_pkt),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .drop          (out_drop),
      .early_end_lost(out_early_end_lost)
  );

  // Drive the gain strobes
  assign agc_freeze  = seq_freeze;
  assign agc_release = seq_release;

  // Collect status for the registers
  always_comb begin
    status = '0;
    status.detect = seq_detect;
    status.false_trig = seq_false_trig;
    status.sync_fail = seq_sync_fail;
    status.pkt_done = pkt_done;
    status.drop = out_drop;
    status.fft_ovf = sym_ready && sym_ovf && !draining;
    status.valid_mismatch = valid_mismatch;
    status.early_end_lost = out_early_end_lost || |cut_lost;
    status.align_overrun = |cut;
    status.saturated[NUM_ANT-1:0] = sat_strobe;
    status.coarse_valid = acq_valid;
    status.coarse_angle = acq_angle;
    status.residual_valid = corr_valid[0] && !draining;
    status.residual_delta = corr[0].delta;
    status.decision_valid = dec_valid;
    status.fail_code = dec_reason;
    status.theta1 = dec_theta1;
    status.theta2 = dec_theta2;
    status.estimate = dec_estimate;
    status.exp_valid = sym_ready && !draining;
    status.block_exp = sym_exp;
    status.slip_early = slip_ack && !slip_ack_req.late;
    status.slip_late = slip_ack && slip_ack_req.late;
    status.smooth_valid = chest_done && !draining;
    status.smooth_set = chest_set;
    status.seq_state = seq_state;
  end

  // Track the channel estimate of each context for the checks below
  logic [1:0] chest_ready_q;
  logic drained_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_ready_q <= '0;
    end else begin
      if (sym_ready && sym_tag.kind == CK_KIND_LS1) begin
        chest_ready_q[sym_tag.pkt] <= 1'b0;
      end
      if (chest_done) begin
        chest_ready_q[chest_pkt] <= 1'b1;
      end
    end
  end

  // Note the span from a drain's end to the next window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q <= 1'b0;
    end else if (drain_start || win_first) begin
      drained_q <= 1'b0;
    end else if (drain_left_q == DRAIN_W'(1'b1)) begin
      drained_q <= 1'b1;
    end
  end

  // Assertions
  data_after_channel_estimate :
  assert property (@(posedge clk) disable iff (!rst_n)
    sym_ready && sym_tag.kind == CK_KIND_DATA |-> chest_ready_q[sym_tag.pkt]);
  pilots_after_normalizer :
  assert property (@(posedge clk) disable iff (!rst_n)
    pil_valid && pil_tag.kind == CK_KIND_DATA |-> norm_ready);
  packet_done_of_framed_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_done |-> ctx_slots[pkt_done_pkt].num_data != '0);
  fft_lanes_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_valid == {NUM_ANT{fft_valid[0]}} && fft_first == {NUM_ANT{fft_first[0]}} &&
        fft_last == {NUM_ANT{fft_last[0]}} && fft_k == {NUM_ANT{fft_k[0]}} &&
        fft_exp == {NUM_ANT{fft_exp[0]}} && fft_tag == {NUM_ANT{fft_tag[0]}});
  freeze_and_release_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(agc_freeze && agc_release));
  nothing_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    drained_q |-> !(fft_valid[0] || sym_ready || pil_valid || chest_done || pilh_valid ||
        |corr_valid || trk_valid || slip_valid || beat_valid));

endmodule
