// Equalizer unit test harness

module ck_equalize_tb
  import ck_pkg::*;
#(
    parameter int unsigned NUM_ANT = 4,
    parameter int unsigned CH_RD_LATENCY = 2
) (
    input  logic        clk,
    input  logic        start,
    input  logic [31:0] num_cycles,
    output logic        done
);

  localparam ck_cfg_t CFG = '{num_ant: NUM_ANT};
  localparam int unsigned TAG_W = $bits(ck_tag_t);
  localparam int unsigned STIM_W = 128;
  localparam int unsigned MAX_CYCLES = 1 << 14;
  localparam int unsigned MAX_SYMBOLS = 16;
  localparam int unsigned MAX_CHANNELS = 4;
  localparam int unsigned SYMBOL_ID_W = 4;
  localparam int unsigned CHANNEL_ID_W = 2;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned CTX_W = 32;

  // Stimulus word fields
  localparam int unsigned F_RST_N = 0;
  localparam int unsigned F_SYM_READY = 1;
  localparam int unsigned F_SYM_SLOT = 2;
  localparam int unsigned F_SYM_EXP = 3;
  localparam int unsigned F_SYM_ID = 7;
  localparam int unsigned F_CHAN_ID = 11;
  localparam int unsigned F_SYM_TAG = 16;
  localparam int unsigned F_TRK_VALID = 40;
  localparam int unsigned F_TRK_TAG = 41;
  localparam int unsigned F_TRK_PHASE = 64;
  localparam int unsigned F_TRK_SLOPE = 80;

  logic rst_n;
  ck_ctx_slots_t ctx_slots;
  ck_pilot_mask_t pilot_mask;
  logic sym_ready;
  logic sym_slot;
  ck_tag_t sym_tag;
  logic [EXP_W-1:0] sym_exp;
  logic trk_valid;
  ck_tag_t trk_tag;
  logic [ANGLE_W-1:0] trk_phase;
  logic signed [15:0] trk_slope;
  logic eq_rd_en;
  logic eq_rd_slot;
  logic [PAIR_IDX_W-1:0] eq_rd_pair;
  ck_bin_pair_t eq_rd_data[NUM_ANT];
  logic ch_rd_en;
  logic [PAIR_IDX_W-1:0] ch_rd_pair;
  ck_chan_pair_t ch_rd_data[NUM_ANT];
  logic beat_valid;
  ck_axis_beat_t beat;
  logic beat_pkt;

  logic [STIM_W-1:0] stim_mem[MAX_CYCLES];
  logic [WORD_W-1:0] symbol_mem[MAX_SYMBOLS*PAIRS_PER_SYMBOL*NUM_ANT];
  logic [WORD_W-1:0] channel_mem[MAX_CHANNELS*PAIRS_PER_SYMBOL*NUM_ANT];
  logic [CTX_W-1:0] ctx_mem[2];
  logic [FFT_N-1:0] mask_mem[1];
  logic [STIM_W-1:0] stim;
  logic [SYMBOL_ID_W-1:0] slot_symbol[2];
  logic [CHANNEL_ID_W-1:0] channel_id;
  ck_bin_pair_t bin_stage[2][NUM_ANT];
  ck_chan_pair_t chan_stage[CH_RD_LATENCY][NUM_ANT];
  string dir;
  int out_file;
  int probe_file;
  int cycle_count;

  ck_equalize #(
      .CFG          (CFG),
      .CH_RD_LATENCY(CH_RD_LATENCY)
  ) u_dut (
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
      .eq_rd_data(eq_rd_data),
      .ch_rd_en  (ch_rd_en),
      .ch_rd_pair(ch_rd_pair),
      .ch_rd_data(ch_rd_data),
      .beat_valid(beat_valid),
      .beat      (beat),
      .beat_pkt  (beat_pkt)
  );

  // Answer bin store reads two cycles later
  always_ff @(posedge clk) begin
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      if (eq_rd_en) begin
        bin_stage[0][a] <= symbol_mem[(32'(slot_symbol[eq_rd_slot]) * PAIRS_PER_SYMBOL
            + 32'(eq_rd_pair)) * NUM_ANT + a];
      end else begin
        bin_stage[0][a] <= 'x;
      end
      bin_stage[1][a] <= bin_stage[0][a];
    end
  end

  assign eq_rd_data = bin_stage[1];

  // Answer channel reads CH_RD_LATENCY cycles later
  always_ff @(posedge clk) begin
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      if (ch_rd_en) begin
        chan_stage[0][a] <= channel_mem[(32'(channel_id) * PAIRS_PER_SYMBOL
            + 32'(ch_rd_pair)) * NUM_ANT + a];
      end else begin
        chan_stage[0][a] <= 'x;
      end
      for (int unsigned s = 1; s < CH_RD_LATENCY; s++) begin
        chan_stage[s][a] <= chan_stage[s-1][a];
      end
    end
  end

  assign ch_rd_data = chan_stage[CH_RD_LATENCY-1];

  // Drive the control inputs of one cycle
  task automatic apply(input logic [STIM_W-1:0] word);
    rst_n = word[F_RST_N];
    sym_ready = word[F_SYM_READY];
    sym_slot = word[F_SYM_SLOT];
    sym_exp = word[F_SYM_EXP+:EXP_W];
    sym_tag = word[F_SYM_TAG+:TAG_W];
    trk_valid = word[F_TRK_VALID];
    trk_tag = word[F_TRK_TAG+:TAG_W];
    trk_phase = word[F_TRK_PHASE+:ANGLE_W];
    trk_slope = word[F_TRK_SLOPE+:16];
    channel_id = word[F_CHAN_ID+:CHANNEL_ID_W];
    if (sym_ready) begin
      slot_symbol[sym_slot] = word[F_SYM_ID+:SYMBOL_ID_W];
    end
  endtask

  // Load the packet contexts
  task automatic load_contexts();
    ctx_slots = '0;
    for (int unsigned p = 0; p < 2; p++) begin
      ctx_slots[p].ant_mask = ctx_mem[p][16+:MAX_ANT];
      ctx_slots[p].eq.out_scale = ctx_mem[p][8+:8];
      ctx_slots[p].eq.weight_scale = ctx_mem[p][0+:8];
    end
  endtask

  // Open a file that the test wrote, or stop
  task automatic require_file(input string name);
    probe_file = $fopen({dir, "/", name}, "r");
    if (probe_file == 0) begin
      $fatal(1, "ck_equalize_tb: cannot open %s/%s", dir, name);
    end
    $fclose(probe_file);
  endtask

  // Play the stimulus on each start request
  initial begin
    done = 1'b0;
    slot_symbol[0] = '0;
    slot_symbol[1] = '0;
    apply('0);
    if (!$value$plusargs("equalize_dir=%s", dir)) begin
      $fatal(1, "ck_equalize_tb: +equalize_dir is not set");
    end
    forever begin
      @(posedge start);
      require_file("stim.hex");
      require_file("symbols.hex");
      require_file("channels.hex");
      require_file("ctx.hex");
      require_file("mask.hex");
      $readmemh({dir, "/stim.hex"}, stim_mem);
      $readmemh({dir, "/symbols.hex"}, symbol_mem);
      $readmemh({dir, "/channels.hex"}, channel_mem);
      $readmemh({dir, "/ctx.hex"}, ctx_mem);
      $readmemh({dir, "/mask.hex"}, mask_mem);
      load_contexts();
      pilot_mask = mask_mem[0];
      out_file   = $fopen({dir, "/out.txt"}, "w");
      if (out_file == 0) begin
        $fatal(1, "ck_equalize_tb: cannot write %s/out.txt", dir);
      end
      cycle_count = int'(num_cycles);
      for (int cycle = 0; cycle < cycle_count; cycle++) begin
        @(negedge clk);
        if (beat_valid) begin
          $fwrite(out_file, "B %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle,
                  beat_pkt, beat.last, beat.user.pkt_first, beat.user.pkt_last,
                  beat.user.early_end, int'(beat.data[0].i), int'(beat.data[0].q), beat.data[0].weight,
                  int'(beat.data[1].i), int'(beat.data[1].q), beat.data[1].weight, 0);
        end
        if (eq_rd_en || ch_rd_en) begin
          $fwrite(out_file, "R %0d %0d %0d %0d %0d %0d\n", cycle, eq_rd_en, eq_rd_slot, eq_rd_pair,
                  ch_rd_en, ch_rd_pair);
        end
        stim = stim_mem[cycle];
        apply(stim);
      end
      @(negedge clk);
      $fclose(out_file);
      done = 1'b1;
      @(negedge start);
      done = 1'b0;
    end
  end

endmodule
