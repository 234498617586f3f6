// Shared block testbench

module ck_common_tb;
  import ck_pkg::*;

  logic clk;
  logic start_mul;
  logic start_cmul;
  logic start_cordic;
  logic start_sincos;
  logic start_ram;
  logic done_mul;
  logic done_cmul;
  logic done_cordic;
  logic done_sincos;
  logic done_ram;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Multipliers
  localparam int unsigned NUM_MULS = 5;
  localparam int unsigned MUL_A_W[NUM_MULS] = '{16, 12, 7, 18, 2};
  localparam int unsigned MUL_B_W[NUM_MULS] = '{16, 12, 6, 11, 2};
  logic [NUM_MULS-1:0] mul_done;

  for (genvar m = 0; m < NUM_MULS; m++) begin : g_mul
    localparam int unsigned A_W = MUL_A_W[m];
    localparam int unsigned B_W = MUL_B_W[m];
    logic [63:0] stimulus;
    logic signed [A_W+B_W-1:0] p;

    ck_unit_port #(
        .IN_W(64),
        .OUT_W(A_W + B_W),
        .NAME($sformatf("mul_%0dx%0d", A_W, B_W)),
        .MAX_WORDS(70000),
        .TAIL_CYCLES(40),
        .RECORD_AFTER_DRIVE(1'b0)
    ) u_port (
        .clk     (clk),
        .start   (start_mul),
        .stimulus(stimulus),
        .result  (p),
        .done    (mul_done[m])
    );

    ck_mul #(
        .A_W(A_W),
        .B_W(B_W)
    ) u_dut (
        .clk(clk),
        .a  (stimulus[32+:A_W]),
        .b  (stimulus[0+:B_W]),
        .p  (p)
    );
  end

  assign done_mul = &mul_done;

  // Complex multipliers
  localparam int unsigned NUM_CMULS = 2;
  localparam int unsigned CMUL_A_W[NUM_CMULS] = '{16, 12};
  localparam int unsigned CMUL_B_W[NUM_CMULS] = '{16, 17};
  logic [NUM_CMULS-1:0] cmul_done;

  for (genvar m = 0; m < NUM_CMULS; m++) begin : g_cmul
    localparam int unsigned A_W = CMUL_A_W[m];
    localparam int unsigned B_W = CMUL_B_W[m];
    logic [127:0] stimulus;
    logic signed [A_W+B_W:0] p_re;
    logic signed [A_W+B_W:0] p_im;

    ck_unit_port #(
        .IN_W(128),
        .OUT_W(2 * (A_W + B_W + 1)),
        .NAME($sformatf("cmul_%0dx%0d", A_W, B_W)),
        .MAX_WORDS(70000),
        .TAIL_CYCLES(40),
        .RECORD_AFTER_DRIVE(1'b0)
    ) u_port (
        .clk     (clk),
        .start   (start_cmul),
        .stimulus(stimulus),
        .result  ({p_re, p_im}),
        .done    (cmul_done[m])
    );

    ck_cmul #(
        .A_W(A_W),
        .B_W(B_W)
    ) u_dut (
        .clk   (clk),
        .conj_b(stimulus[96]),
        .a_re  (stimulus[72+:A_W]),
        .a_im  (stimulus[48+:A_W]),
        .b_re  (stimulus[24+:B_W]),
        .b_im  (stimulus[0+:B_W]),
        .p_re  (p_re),
        .p_im  (p_im)
    );
  end

  assign done_cmul = &cmul_done;

  // Vectoring CORDIC
  localparam int unsigned NUM_CORDICS = 2;
  localparam int unsigned CORDIC_IN_W[NUM_CORDICS] = '{16, 24};
  localparam int unsigned CORDIC_ITER[NUM_CORDICS] = '{16, 20};
  logic [NUM_CORDICS-1:0] cordic_done;

  for (genvar c = 0; c < NUM_CORDICS; c++) begin : g_cordic
    localparam int unsigned IN_W = CORDIC_IN_W[c];
    localparam int unsigned ITER = CORDIC_ITER[c];
    logic [63:0] stimulus;
    logic signed [ANGLE_W-1:0] angle;
    logic signed [IN_W+1:0] mag;

    ck_unit_port #(
        .IN_W(64),
        .OUT_W(ANGLE_W + IN_W + 2),
        .NAME($sformatf("cordic_%0d_%0d", IN_W, ITER)),
        .MAX_WORDS(70000),
        .TAIL_CYCLES(40),
        .RECORD_AFTER_DRIVE(1'b0)
    ) u_port (
        .clk     (clk),
        .start   (start_cordic),
        .stimulus(stimulus),
        .result  ({angle, mag}),
        .done    (cordic_done[c])
    );

    ck_cordic_vec #(
        .IN_W(IN_W),
        .ITER(ITER)
    ) u_dut (
        .clk      (clk),
        .in_x     (stimulus[32+:IN_W]),
        .in_y     (stimulus[0+:IN_W]),
        .out_angle(angle),
        .out_mag  (mag)
    );
  end

  assign done_cordic = &cordic_done;

  // Sine and cosine
  logic [15:0] phase;
  logic signed [15:0] cos_value;
  logic signed [15:0] sin_value;

  ck_unit_port #(
      .IN_W(16),
      .OUT_W(32),
      .NAME("sincos"),
      .MAX_WORDS(70000),
      .TAIL_CYCLES(40),
      .RECORD_AFTER_DRIVE(1'b0)
  ) u_sincos_port (
      .clk     (clk),
      .start   (start_sincos),
      .stimulus(phase),
      .result  ({cos_value, sin_value}),
      .done    (done_sincos)
  );

  ck_sincos u_sincos (
      .clk     (clk),
      .in_phase(phase),
      .out_cos (cos_value),
      .out_sin (sin_value)
  );

  // RAM wrappers, flops and every macro kind
  localparam int unsigned NUM_RAMS_1R1W = 5;
  localparam int unsigned RAM_1R1W_DEPTH[NUM_RAMS_1R1W] = '{64, 384, 64, 32, 768};
  localparam int unsigned RAM_1R1W_WIDTH[NUM_RAMS_1R1W] = '{32, 80, 128, 140, 48};
  localparam int unsigned NUM_RAMS_1P = 5;
  localparam int unsigned RAM_1P_DEPTH[NUM_RAMS_1P] = '{100, 512, 128, 512, 256};
  localparam int unsigned RAM_1P_WIDTH[NUM_RAMS_1P] = '{24, 32, 100, 64, 40};
  logic [NUM_RAMS_1R1W+NUM_RAMS_1P-1:0] ram_done;

  for (genvar r = 0; r < NUM_RAMS_1R1W; r++) begin : g_ram_1r1w
    localparam int unsigned DEPTH = RAM_1R1W_DEPTH[r];
    localparam int unsigned WIDTH = RAM_1R1W_WIDTH[r];
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    logic [255:0] stimulus;
    logic [WIDTH-1:0] rd_data;

    ck_unit_port #(
        .IN_W(256),
        .OUT_W(WIDTH),
        .NAME($sformatf("ram_1r1w_%0dx%0d", DEPTH, WIDTH)),
        .MAX_WORDS(70000),
        .TAIL_CYCLES(40),
        .RECORD_AFTER_DRIVE(1'b0)
    ) u_port (
        .clk     (clk),
        .start   (start_ram),
        .stimulus(stimulus),
        .result  (rd_data),
        .done    (ram_done[r])
    );

    ck_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk    (clk),
        .wr_en  (stimulus[48]),
        .wr_addr(stimulus[32+:ADDR_W]),
        .wr_data(stimulus[64+:WIDTH]),
        .rd_en  (stimulus[16]),
        .rd_addr(stimulus[0+:ADDR_W]),
        .rd_data(rd_data)
    );
  end

  for (genvar r = 0; r < NUM_RAMS_1P; r++) begin : g_ram_1p
    localparam int unsigned DEPTH = RAM_1P_DEPTH[r];
    localparam int unsigned WIDTH = RAM_1P_WIDTH[r];
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    logic [255:0] stimulus;
    logic [WIDTH-1:0] rd_data;

    ck_unit_port #(
        .IN_W(256),
        .OUT_W(WIDTH),
        .NAME($sformatf("ram_1p_%0dx%0d", DEPTH, WIDTH)),
        .MAX_WORDS(70000),
        .TAIL_CYCLES(40),
        .RECORD_AFTER_DRIVE(1'b0)
    ) u_port (
        .clk     (clk),
        .start   (start_ram),
        .stimulus(stimulus),
        .result  (rd_data),
        .done    (ram_done[NUM_RAMS_1R1W+r])
    );

    ck_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk    (clk),
        .en     (stimulus[16]),
        .we     (stimulus[17]),
        .addr   (stimulus[0+:ADDR_W]),
        .wr_data(stimulus[64+:WIDTH]),
        .rd_data(rd_data)
    );
  end

  assign done_ram = &ram_done;

endmodule
