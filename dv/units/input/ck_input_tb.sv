// Input stage testbench

module ck_input_tb;
  import ck_pkg::*;

  localparam ck_cfg_t CFG = CK_CFG_BUILD;
  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned PAIR_W = $bits(ck_sample_pair_t);
  localparam int unsigned DATA_AT = 2 + 2 * NUM_ANT;
  localparam int unsigned REARM_AT = DATA_AT + NUM_ANT * PAIR_W;
  localparam int unsigned IN_W = REARM_AT + 1 + PIDX_W;
  localparam int unsigned OUT_W = 4 + PIDX_W + 1 + NUM_ANT + NUM_ANT * PAIR_W;

  logic clk;
  logic start;
  logic done;
  logic [IN_W-1:0] stimulus;
  logic [OUT_W-1:0] result;

  logic rst_n;
  logic enable;
  logic [NUM_ANT-1:0] ant_mask;
  logic rearm;
  logic [PIDX_W-1:0] rearm_pidx;
  logic [NUM_ANT-1:0] ant_valid;
  ck_sample_pair_t ant_data[NUM_ANT];
  logic smp_valid;
  logic [PIDX_W-1:0] smp_pidx;
  ck_sample_pair_t smp_data[NUM_ANT];
  logic valid_mismatch;
  logic [NUM_ANT-1:0] sat_strobe;
  logic [NUM_ANT*PAIR_W-1:0] smp_flat;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Unpack the stimulus word
  assign rst_n = stimulus[0];
  assign enable = stimulus[1];
  assign ant_mask = stimulus[2+:NUM_ANT];
  assign ant_valid = stimulus[2+NUM_ANT+:NUM_ANT];
  assign rearm = stimulus[REARM_AT];
  assign rearm_pidx = stimulus[REARM_AT+1+:PIDX_W];

  for (genvar a = 0; a < NUM_ANT; a++) begin : g_ant
    assign ant_data[a] = stimulus[DATA_AT+a*PAIR_W+:PAIR_W];
    assign smp_flat[a*PAIR_W+:PAIR_W] = smp_data[a];
  end

  assign result = {smp_flat, sat_strobe, valid_mismatch, smp_pidx, 3'b000, smp_valid};

  ck_input #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .ant_mask      (ant_mask),
      .rearm         (rearm),
      .rearm_pidx    (rearm_pidx),
      .ant_valid     (ant_valid),
      .ant_data      (ant_data),
      .smp_valid     (smp_valid),
      .smp_pidx      (smp_pidx),
      .smp_data      (smp_data),
      .valid_mismatch(valid_mismatch),
      .sat_strobe    (sat_strobe)
  );

  ck_unit_port #(
      .IN_W (IN_W),
      .OUT_W(OUT_W),
      .NAME ("input")
  ) u_port (
      .clk     (clk),
      .start   (start),
      .stimulus(stimulus),
      .result  (result),
      .done    (done)
  );

endmodule
