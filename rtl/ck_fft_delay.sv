// FFT delay line in RAM

module ck_fft_delay #(
    parameter int unsigned WIDTH = 36,
    parameter int unsigned DELAY = 126
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  localparam int unsigned ADDR_W = $clog2(DELAY);
  localparam int unsigned DEPTH = 2 ** ADDR_W;
  localparam logic [ADDR_W-1:0] READ_AHEAD = ADDR_W'(DEPTH - DELAY + 1);
  localparam logic [ADDR_W-1:0] ADDR_STEP = 1;

  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;

  // Advance the write pointer every cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr <= '0;
    end else begin
      write_addr <= write_addr + ADDR_STEP;
    end
  end

  // Read the word written DELAY - 1 cycles ago
  // The read data register of the RAM adds the last cycle of delay.
  assign read_addr = write_addr + READ_AHEAD;

  ck_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(write_addr),
      .wr_data(in_data),
      .rd_en  (1'b1),
      .rd_addr(read_addr),
      .rd_data(out_data)
  );

  // Parameter checks
  if (DELAY < 2) begin : g_delay_check
    $error("ck_fft_delay: DELAY must be at least 2");
  end

  // Read and write never meet
  assert property (@(posedge clk) disable iff (!rst_n) read_addr != write_addr)
  else $error("ck_fft_delay: read and write address meet");

endmodule
