// Framer unit test harness

module ck_framer_tb
  import ck_pkg::*;
#(
    parameter int unsigned NUM_ANT = 4
) (
    input  logic        clk,
    input  logic        start,
    input  logic [31:0] num_cycles,
    output logic        done
);

  localparam ck_cfg_t CFG = '{num_ant: NUM_ANT};
  localparam int unsigned STIM_W = 128;
  localparam int unsigned MAX_CYCLES = 1 << 17;

  // Stimulus word fields
  localparam int unsigned F_RST_N = 0;
  localparam int unsigned F_ENABLE = 1;
  localparam int unsigned F_SMP_VALID = 2;
  localparam int unsigned F_SMP_PIDX = 3;
  localparam int unsigned F_ROT_VALID = 18;
  localparam int unsigned F_ROT_PIDX = 19;
  localparam int unsigned F_ROT_VER = 34;
  localparam int unsigned F_FREEZE = 42;
  localparam int unsigned F_FALSE_TRIG = 43;
  localparam int unsigned F_FALL = 44;
  localparam int unsigned F_DEC_VALID = 45;
  localparam int unsigned F_DEC_OK = 46;
  localparam int unsigned F_DEC_START = 47;
  localparam int unsigned F_SLIP_VALID = 63;
  localparam int unsigned F_SLIP_PKT = 64;
  localparam int unsigned F_SLIP_LATE = 65;
  localparam int unsigned F_CP_LONG = 66;
  localparam int unsigned F_NUM_DATA = 67;
  localparam int unsigned F_ANT_MASK = 77;
  localparam int unsigned F_SLIP_WIN = 81;
  localparam int unsigned F_TRIG_SAMPLE = 92;

  logic           [ STIM_W-1:0]            stim_mem        [MAX_CYCLES];
  logic           [ STIM_W-1:0]            stim;
  string                                   dir;
  int                                      out_file;
  int                                      probe_file;
  logic           [        2:0]            last_state;

  // Inputs of the units
  logic                                    rst_n;
  logic                                    enable;
  logic                                    smp_valid;
  logic           [ PIDX_W-1:0]            smp_pidx;
  logic                                    rot_valid;
  logic           [ PIDX_W-1:0]            rot_pidx;
  logic           [        1:0][VER_W-1:0] rot_ver;
  ck_derot_pair_t [NUM_ANT-1:0]            rot_data;
  logic                                    trigger;
  logic                                    trig_sample;
  logic                                    false_trig;
  logic                                    fall_valid;
  logic                                    dec_valid;
  logic                                    dec_ok;
  logic           [ SIDX_W-1:0]            dec_start_sidx;
  logic                                    slip_valid;
  ck_slip_req_t                            slip_req;
  ck_ctx_t                                 ctx_next;

  // Connections between the units
  logic           [ PIDX_W-1:0]            wr_next_pidx;
  logic                                    rd_en;
  logic           [ PIDX_W-1:0]            rd_pidx;
  ck_derot_pair_t [NUM_ANT-1:0]            rd_data;
  logic           [        1:0][VER_W-1:0] rd_ver;
  logic                                    keep_valid;
  logic           [ PIDX_W-1:0]            keep_pidx;
  ck_ctx_slots_t                           ctx_slots;
  logic                                    cur_pkt;
  logic                                    seq_abort;
  logic                                    slip_ack;
  ck_slip_req_t                            slip_ack_req;
  logic           [  SYM_CNT_W:0]          slip_win;
  logic           [  SYM_CNT_W:0]          slip_ack_win;

  // Observed outputs
  logic                                    win_valid;
  logic                                    win_first;
  ck_derot_pair_t [NUM_ANT-1:0]            win_data;
  ck_tag_t                                 win_tag;
  logic                                    pkt_done;
  logic                                    pkt_done_pkt;
  logic           [        1:0]            cut;
  logic           [        1:0][SYM_CNT_W-1:0] cut_data;
  logic                                    arm;
  logic                                    rearm;
  logic                                    agc_freeze;
  logic                                    agc_release;
  logic                                    port_freeze_q;
  logic                                    port_release_q;
  logic           [MAX_ANT-1:0]            ant_mask;
  logic           [        2:0]            stat_state;
  logic                                    stat_detect;
  logic                                    stat_false_trig;
  logic                                    stat_sync_fail;

  // Make every sample carry its own index and antenna
  function automatic ck_derot_t sample_value(input logic [SIDX_W-1:0] index,
                                             input logic [1:0] antenna);
    ck_derot_t value;
    value.re = index[DEROT_W-1:0];
    value.im = DEROT_W'({antenna, 4'd0, index[SIDX_W-1:DEROT_W]});
    return value;
  endfunction

  always_comb begin
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      rot_data[a][0] = sample_value({rot_pidx, 1'b0}, 2'(a));
      rot_data[a][1] = sample_value({rot_pidx, 1'b1}, 2'(a));
    end
  end

  ck_align_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .rot_valid   (rot_valid),
      .rot_pidx    (rot_pidx),
      .rot_data    (rot_data),
      .rot_ver     (rot_ver),
      .rd_en       (rd_en),
      .rd_pidx     (rd_pidx),
      .rd_data     (rd_data),
      .rd_ver      (rd_ver),
      .wr_next_pidx(wr_next_pidx),
      .keep_valid  (keep_valid),
      .keep_pidx   (keep_pidx)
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
      .buf_wr_next_pidx(wr_next_pidx),
      .buf_rd_en       (rd_en),
      .buf_rd_pidx     (rd_pidx),
      .buf_rd_data     (rd_data),
      .buf_rd_ver      (rd_ver),
      .buf_keep_valid  (keep_valid),
      .buf_keep_pidx   (keep_pidx),
      .win_valid       (win_valid),
      .win_first       (win_first),
      .win_data        (win_data),
      .win_tag         (win_tag),
      .pkt_done        (pkt_done),
      .pkt_done_pkt    (pkt_done_pkt),
      .cut             (cut),
      .cut_data        (cut_data)
  );

  ck_rx_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .ctx_next       (ctx_next),
      .smp_valid      (smp_valid),
      .smp_pidx       (smp_pidx),
      .trigger        (trigger),
      .trig_sample    (trig_sample),
      .false_trig     (false_trig),
      .fall_valid     (fall_valid),
      .dec_valid      (dec_valid),
      .dec_ok         (dec_ok),
      .dec_start_sidx (dec_start_sidx),
      .slip_ack       (slip_ack),
      .slip_ack_req   (slip_ack_req),
      .ctx_slots      (ctx_slots),
      .cur_pkt        (cur_pkt),
      .arm            (arm),
      .rearm          (rearm),
      .seq_abort      (seq_abort),
      .agc_freeze     (agc_freeze),
      .agc_release    (agc_release),
      .ant_mask       (ant_mask),
      .stat_state     (stat_state),
      .stat_detect    (stat_detect),
      .stat_false_trig(stat_false_trig),
      .stat_sync_fail (stat_sync_fail)
  );

  // Sample the gain strobes at the clock edge
  // They follow this cycle's detector events, which change at the falling edge, so the
  // line of the next cycle reports them.
  always_ff @(posedge clk) begin
    port_freeze_q  <= agc_freeze;
    port_release_q <= agc_release;
  end

  // Apply one stimulus word
  task automatic apply(input logic [STIM_W-1:0] word);
    rst_n = word[F_RST_N];
    enable = word[F_ENABLE];
    smp_valid = word[F_SMP_VALID];
    smp_pidx = word[F_SMP_PIDX+:PIDX_W];
    rot_valid = word[F_ROT_VALID];
    rot_pidx = word[F_ROT_PIDX+:PIDX_W];
    rot_ver = word[F_ROT_VER+:2*VER_W];
    trigger = word[F_FREEZE];
    trig_sample = word[F_TRIG_SAMPLE];
    false_trig = word[F_FALSE_TRIG];
    fall_valid = word[F_FALL];
    dec_valid = word[F_DEC_VALID];
    dec_ok = word[F_DEC_OK];
    dec_start_sidx = word[F_DEC_START+:SIDX_W];
    slip_valid = word[F_SLIP_VALID];
    slip_req.pkt = word[F_SLIP_PKT];
    slip_req.late = word[F_SLIP_LATE];
    slip_win = word[F_SLIP_WIN+:SYM_CNT_W+1];
    ctx_next = '0;
    ctx_next.cp_long = word[F_CP_LONG];
    ctx_next.num_data = word[F_NUM_DATA+:SYM_CNT_W];
    ctx_next.ant_mask = word[F_ANT_MASK+:MAX_ANT];
  endtask

  // Write one line for every cycle with activity
  task automatic record(input int cycle);
    logic strobes;
    strobes = win_valid || pkt_done || slip_ack || rearm || port_freeze_q || port_release_q
        || seq_abort || stat_detect || stat_false_trig || stat_sync_fail || |cut;
    if (strobes || stat_state != last_state || cycle == 0) begin
      $fwrite(out_file,
              "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %h",
              cycle, win_valid, win_first, win_tag.pkt, win_tag.kind, win_tag.index, win_tag.last,
              win_tag.slip, win_tag.nco_ver, pkt_done, pkt_done_pkt, slip_ack, slip_ack_req.pkt,
              slip_ack_req.late, slip_ack_win, rearm, port_release_q, port_freeze_q, seq_abort,
              {stat_detect, stat_false_trig, stat_sync_fail},
              stat_state, cur_pkt, {arm, ant_mask});
      $fwrite(out_file, " %0d %0d %0d", cut, cut_data[0], cut_data[1]);
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        $fwrite(out_file, " %h", win_data[a]);
      end
      $fwrite(out_file, "\n");
    end
    last_state = stat_state;
  endtask

  // Play the stimulus file on each start request
  initial begin
    done = 1'b0;
    apply('0);
    if (!$value$plusargs("framer_dir=%s", dir)) begin
      $fatal(1, "ck_framer_tb: +framer_dir is not set");
    end
    forever begin
      @(posedge start);
      probe_file = $fopen({dir, "/stim.hex"}, "r");
      if (probe_file == 0) begin
        $fatal(1, "ck_framer_tb: cannot open %s/stim.hex", dir);
      end
      $fclose(probe_file);
      $readmemh({dir, "/stim.hex"}, stim_mem);
      out_file = $fopen({dir, "/out.txt"}, "w");
      if (out_file == 0) begin
        $fatal(1, "ck_framer_tb: cannot write %s/out.txt", dir);
      end
      apply(stim_mem[0]);
      for (int cycle = 0; cycle < int'(num_cycles); cycle++) begin
        @(negedge clk);
        record(cycle);
        stim = stim_mem[cycle];
        apply(stim);
      end
      @(negedge clk);
      $fclose(out_file);

      // Hold the units in reset between scenarios
      apply('0);
      done = 1'b1;
      @(negedge start);
      done = 1'b0;
    end
  end

endmodule
