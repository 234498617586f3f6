// Bin store and channel estimator testbench

module ck_chest_tb;
  import ck_pkg::*;

  localparam ck_cfg_t CFG = CK_CFG_BUILD;
  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned STIM_W = 288;
  localparam int unsigned MAX_CYCLES = 20000;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned READ_LATENCY = 2;

  logic clk;
  logic rst_n;
  logic start;
  logic done;
  int unsigned cycle;
  int unsigned num_cycles;
  logic [STIM_W-1:0] stim_mem[MAX_CYCLES];
  string directory;

  // Stimulus fields
  logic fft_valid;
  logic fft_first;
  logic fft_last;
  logic [PAIR_IDX_W-1:0] fft_k;
  ck_bin_pair_t fft_data[NUM_ANT];
  ck_tag_t fft_tag;
  logic [EXP_W-1:0] fft_exp;
  logic fft_ovf;
  ck_ctx_slots_t ctx_slots;
  ck_long_qpsk_t long_qpsk;
  ck_pilot_mask_t pilot_mask;
  ck_pilot_table_t pilot_table;

  // Bin store outputs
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
  ck_bin_pair_t ce_rd_data[NUM_ANT];
  logic eq_rd_en;
  logic eq_rd_slot;
  logic [PAIR_IDX_W-1:0] eq_rd_pair;
  ck_bin_pair_t eq_rd_data[NUM_ANT];

  // Channel estimator outputs
  logic corr_valid;
  ck_nco_corr_t corr;
  logic chest_done;
  logic chest_pkt;
  logic [SMOOTH_SET_W-1:0] chest_set;
  logic pilh_valid;
  logic [PILOT_IDX_W-1:0] pilh_index;
  ck_chan_t pilh_data[NUM_ANT];
  logic ch_rd_en;
  logic [PAIR_IDX_W-1:0] ch_rd_pair;
  ck_chan_pair_t ch_rd_data[NUM_ANT];

  // Reader state
  int eq_left;
  int unsigned eq_symbol;
  int ch_left;
  logic [READ_LATENCY:1] eq_pending;
  logic [READ_LATENCY:1][PAIR_IDX_W-1:0] eq_pending_pair;
  logic [READ_LATENCY:1][15:0] eq_pending_symbol;
  logic [READ_LATENCY:1] ch_pending;
  logic [READ_LATENCY:1][PAIR_IDX_W-1:0] ch_pending_pair;

  int sym_file;
  int pil_file;
  int eq_file;
  int wr_file;
  int pilh_file;
  int corr_file;
  int done_file;
  int ch_file;
  int angle_file;

  // Probe the channel SRAM write data
  logic [63:0] wr_words[NUM_ANT];

  for (genvar a = 0; a < NUM_ANT; a++) begin : g_probe
    assign wr_words[a] = u_chest.g_ant[a].u_antenna.ram_wr_data;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  ck_bin_store #(
      .CFG(CFG)
  ) u_bin_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .fft_valid  (fft_valid),
      .fft_first  (fft_first),
      .fft_last   (fft_last),
      .fft_k      (fft_k),
      .fft_data   (fft_data),
      .fft_tag    (fft_tag),
      .fft_exp    (fft_exp),
      .fft_ovf    (fft_ovf),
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
      .corr_valid (corr_valid),
      .corr       (corr),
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

  initial begin
    rst_n = 1'b0;
    done = 1'b0;
    fft_valid = 1'b0;
    eq_rd_en = 1'b0;
    ch_rd_en = 1'b0;
    if (!$value$plusargs("chest_dir=%s", directory)) begin
      $fatal(1, "chest_tb: no +chest_dir given");
    end
  end

  // Read the software tables and settings
  task automatic load_tables();
    int file;
    int value;
    int tap;
    file = $fopen({directory, "/tables.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "chest_tb: cannot open tables.txt");
    end
    ctx_slots = '0;
    for (int s = 0; s < 2; s++) begin
      void'($fscanf(file, "%d", value));
      ctx_slots[s].cp_long = value[0];
      void'($fscanf(file, "%d", value));
      ctx_slots[s].chest.smooth_en = value[0];
      for (int i = 0; i < SMOOTH_NUM_THR; i++) begin
        void'($fscanf(file, "%d", value));
        ctx_slots[s].chest.smooth_thr[i] = SMOOTH_THR_W'(value);
      end
      for (int w = 0; w < SMOOTH_SETS; w++) begin
        for (int h = 0; h <= SMOOTH_HALF; h++) begin
          for (int j = 0; j <= SMOOTH_HALF; j++) begin
            void'($fscanf(file, "%d", tap));
            ctx_slots[s].chest.smooth_taps[w][h][j] = SMOOTH_TAP_W'(tap);
          end
        end
      end
    end
    for (int n = 0; n < FFT_N; n++) begin
      void'($fscanf(file, "%d", value));
      long_qpsk[n] = value[1:0];
    end
    for (int n = 0; n < FFT_N; n++) begin
      void'($fscanf(file, "%d", value));
      pilot_mask[n] = value[0];
    end
    for (int j = 0; j < NUM_PILOTS; j++) begin
      void'($fscanf(file, "%d", value));
      pilot_table[j].bin = value[BIN_IDX_W-1:0];
      if ($fscanf(file, "%d", value) != 1) begin
        $fatal(1, "chest_tb: tables.txt is short");
      end
      pilot_table[j].qpsk = value[1:0];
    end
    $fclose(file);
  endtask

  // Read the FFT output stream, one word per cycle
  task automatic load_stream();
    int file;
    logic [STIM_W-1:0] word;
    file = $fopen({directory, "/stream.hex"}, "r");
    if (file == 0) begin
      $fatal(1, "chest_tb: cannot open stream.hex");
    end
    num_cycles = 0;
    while ($fscanf(
        file, "%h\n", word
    ) == 1) begin
      if (num_cycles >= MAX_CYCLES) begin
        $fatal(1, "chest_tb: stream longer than %0d cycles", MAX_CYCLES);
      end
      stim_mem[num_cycles] = word;
      num_cycles++;
    end
    $fclose(file);
  endtask

  function automatic int open_log(string name);
    int file;
    file = $fopen({directory, "/", name}, "w");
    if (file == 0) begin
      $fatal(1, "chest_tb: cannot write %s", name);
    end
    return file;
  endfunction

  // Drive one stimulus word
  task automatic drive(input logic [STIM_W-1:0] word);
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      for (int unsigned e = 0; e < 2; e++) begin
        fft_data[a][e].re = word[a*64+e*32+:16];
        fft_data[a][e].im = word[a*64+e*32+16+:16];
      end
    end
    fft_k = word[DATA_W+:PAIR_IDX_W];
    fft_valid = word[264];
    fft_first = word[265];
    fft_last = word[266];
    fft_tag = '0;
    fft_tag.kind = ck_kind_e'(word[268:267]);
    fft_tag.pkt = word[269];
    fft_tag.index = word[270+:SYM_CNT_W];
    fft_exp = word[280+:EXP_W];
    fft_ovf = word[284];
    rst_n = !word[285];
  endtask

  // Log what the units report, sampled mid-cycle
  task automatic record();
    eq_pending = {eq_pending[READ_LATENCY-1:1], eq_rd_en};
    eq_pending_pair = {eq_pending_pair[READ_LATENCY-1:1], eq_rd_pair};
    eq_pending_symbol = {eq_pending_symbol[READ_LATENCY-1:1], 16'(eq_symbol)};
    ch_pending = {ch_pending[READ_LATENCY-1:1], ch_rd_en};
    ch_pending_pair = {ch_pending_pair[READ_LATENCY-1:1], ch_rd_pair};

    if (sym_ready) begin
      $fwrite(sym_file, "%0d %0d %0d %0d %0d %0d %0d\n", cycle, sym_slot, sym_tag.pkt,
              sym_tag.kind, sym_tag.index, sym_exp, sym_ovf);
    end
    if (pil_valid) begin
      $fwrite(pil_file, "%0d %0d %0d %0d %0d", cycle, pil_index, pil_tag.pkt, pil_tag.kind,
              pil_tag.index);
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        $fwrite(pil_file, " %0d %0d", int'(pil_data[a].re), int'(pil_data[a].im));
      end
      $fwrite(pil_file, "\n");
    end
    if (u_chest.ram_wr_en) begin
      $fwrite(wr_file, "%0d %0d %0d", cycle, u_chest.ram_wr_addr, u_chest.ram_wr_final);
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        $fwrite(wr_file, " %0h", wr_words[a]);
      end
      $fwrite(wr_file, "\n");
    end
    if (u_chest.angle_valid) begin
      $fwrite(angle_file, "%0d %0d %0d %0d\n", cycle, u_chest.state, u_chest.angle,
              u_chest.pass_ls2);
    end
    if (pilh_valid) begin
      $fwrite(pilh_file, "%0d %0d", cycle, pilh_index);
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        $fwrite(pilh_file, " %0d %0d", int'(pilh_data[a].re), int'(pilh_data[a].im));
      end
      $fwrite(pilh_file, "\n");
    end
    if (corr_valid) begin
      $fwrite(corr_file, "%0d %0d %0d\n", cycle, corr.pkt, int'(corr.delta));
    end
    if (chest_done) begin
      $fwrite(done_file, "%0d %0d %0d\n", cycle, chest_pkt, chest_set);
    end
    if (eq_pending[READ_LATENCY]) begin
      $fwrite(eq_file, "%0d %0d", eq_pending_symbol[READ_LATENCY], eq_pending_pair[READ_LATENCY]);
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        for (int unsigned e = 0; e < 2; e++) begin
          $fwrite(eq_file, " %0d %0d", int'(eq_rd_data[a][e].re), int'(eq_rd_data[a][e].im));
        end
      end
      $fwrite(eq_file, "\n");
    end
    if (ch_pending[READ_LATENCY]) begin
      $fwrite(ch_file, "%0d %0d", cycle, ch_pending_pair[READ_LATENCY]);
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        for (int unsigned e = 0; e < 2; e++) begin
          $fwrite(ch_file, " %0d %0d", int'(ch_rd_data[a][e].re), int'(ch_rd_data[a][e].im));
        end
      end
      $fwrite(ch_file, "\n");
    end
  endtask

  // Act as the equalizer: read every data symbol and, once, the channel
  task automatic read_ports();
    if (sym_ready && sym_tag.kind == CK_KIND_DATA) begin
      eq_left = PAIRS_PER_SYMBOL;
      eq_rd_slot = sym_slot;
      eq_symbol = 32'(sym_tag.index) + (32'(sym_tag.pkt) << 12);
    end
    eq_rd_en   = eq_left > 0;
    eq_rd_pair = PAIR_IDX_W'(PAIRS_PER_SYMBOL - eq_left);
    if (eq_left > 0) begin
      eq_left--;
    end

    if (chest_done) begin
      ch_left = USED_HALF + 1;
    end
    ch_rd_en   = ch_left > 0;
    ch_rd_pair = PAIR_IDX_W'(PAIRS_PER_SYMBOL - USED_HALF / 2 + USED_HALF + 1 - ch_left);
    if (ch_left > 0) begin
      ch_left--;
    end
  endtask

  // Run one stream
  always @(posedge start) begin
    done = 1'b0;
    load_tables();
    load_stream();
    sym_file = open_log("sym.txt");
    pil_file = open_log("pil.txt");
    eq_file = open_log("eq.txt");
    wr_file = open_log("wr.txt");
    pilh_file = open_log("pilh.txt");
    corr_file = open_log("corr.txt");
    done_file = open_log("done.txt");
    ch_file = open_log("ch.txt");
    angle_file = open_log("angle.txt");
    $display("chest_tb: playing %0d cycles on %0d antennas", num_cycles, NUM_ANT);

    eq_left = 0;
    ch_left = 0;
    eq_pending = '0;
    ch_pending = '0;
    eq_symbol = 0;
    eq_rd_slot = 1'b0;
    drive('0);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < num_cycles; cycle++) begin
      @(negedge clk);
      record();
      read_ports();
      drive(stim_mem[cycle]);
    end

    $fclose(sym_file);
    $fclose(pil_file);
    $fclose(eq_file);
    $fclose(wr_file);
    $fclose(pilh_file);
    $fclose(corr_file);
    $fclose(done_file);
    $fclose(ch_file);
    $fclose(angle_file);
    done = 1'b1;
  end

endmodule
