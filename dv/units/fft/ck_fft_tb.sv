// FFT unit testbench driver

module ck_fft_tb;

  import ck_pkg::*;

  localparam int unsigned MAX_CYCLES = 32768;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned TAG_W = $bits(ck_tag_t);
  localparam int unsigned DATA_W = $bits(ck_derot_pair_t);
  localparam int unsigned STIM_W = 3 + TAG_W + 2 * FFT_LOG2 + DATA_W;
  localparam time HALF_PERIOD = 1ns;

  typedef struct packed {
    logic                reset;
    logic                valid;
    logic                first;
    ck_tag_t             tag;
    logic [FFT_LOG2-1:0] shift_slot1;
    logic [FFT_LOG2-1:0] shift_slot0;
    ck_derot_pair_t      data;
  } stim_t;

  localparam stim_t IDLE = '0;
  localparam stim_t HOLD = '{reset: 1'b1, default: '0};

  logic clk;
  logic rst_n;
  logic start;
  logic done;
  logic [31:0] num_cycles;

  logic in_valid;
  logic in_first;
  ck_derot_pair_t in_data;
  ck_tag_t in_tag;
  ck_ctx_slots_t ctx_slots;
  logic fft_valid;
  logic fft_first;
  logic fft_last;
  logic [PAIR_IDX_W-1:0] fft_k;
  ck_bin_pair_t fft_data;
  ck_tag_t fft_tag;
  logic [EXP_W-1:0] fft_exp;
  logic fft_ovf;

  logic [STIM_W-1:0] stimulus[MAX_CYCLES];
  string directory;
  int output_file;

  ck_fft u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_first (in_first),
      .in_data  (in_data),
      .in_tag   (in_tag),
      .ctx_slots(ctx_slots),
      .fft_valid(fft_valid),
      .fft_first(fft_first),
      .fft_last (fft_last),
      .fft_k    (fft_k),
      .fft_data (fft_data),
      .fft_tag  (fft_tag),
      .fft_exp  (fft_exp),
      .fft_ovf  (fft_ovf)
  );

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  // Drive one input cycle from the stimulus
  task automatic drive(input stim_t word);
    rst_n <= !word.reset;
    in_valid <= word.valid;
    in_first <= word.first;
    in_tag <= word.tag;
    in_data <= word.data;
    ctx_slots <= '0;
    ctx_slots[0].fft_shift <= word.shift_slot0;
    ctx_slots[1].fft_shift <= word.shift_slot1;
  endtask

  // Record the outputs of the cycle before this edge
  task automatic record(input int cycle);
    if (fft_valid) begin
      $fwrite(output_file, "%0d %0d %0d %0d %0d %h %h %0d\n", cycle, fft_first, fft_last, fft_k,
              fft_ovf, fft_data, fft_tag, fft_exp);
    end
  endtask

  // Serve one run per start request
  initial begin
    done  = 1'b0;
    rst_n = 1'b0;
    drive(HOLD);
    if (!$value$plusargs("CK_FFT_DIR=%s", directory)) begin
      $fatal(1, "ck_fft_tb: +CK_FFT_DIR is missing");
    end
    forever begin
      @(posedge start);
      done = 1'b0;
      $readmemh({directory, "/stimulus.hex"}, stimulus, 0, num_cycles - 1);
      output_file = $fopen({directory, "/outputs.txt"}, "w");
      if (output_file == 0) begin
        $fatal(1, "ck_fft_tb: cannot open the output file");
      end

      @(posedge clk);
      drive(HOLD);
      repeat (RESET_CYCLES) @(posedge clk);
      drive(IDLE);
      repeat (2) @(posedge clk);

      for (int cycle = 0; cycle < int'(num_cycles); cycle++) begin
        drive(stim_t'(stimulus[cycle]));
        @(posedge clk);
        record(cycle);
      end

      $fclose(output_file);
      done = 1'b1;
    end
  end

endmodule
