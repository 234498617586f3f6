// Derotated sample alignment buffer

module ck_align_buffer
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD,
    parameter int unsigned DEPTH = ALIGN_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input logic                                        rot_valid,
    input logic           [     PIDX_W-1:0]            rot_pidx,
    input ck_derot_pair_t [CFG.num_ant-1:0]            rot_data,
    input logic           [            1:0][VER_W-1:0] rot_ver,

    input  logic                                        rd_en,
    input  logic           [     PIDX_W-1:0]            rd_pidx,
    output ck_derot_pair_t [CFG.num_ant-1:0]            rd_data,
    output logic           [            1:0][VER_W-1:0] rd_ver,

    output logic [PIDX_W-1:0] wr_next_pidx,

    input logic              keep_valid,
    input logic [PIDX_W-1:0] keep_pidx
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PAIR_W = $bits(ck_derot_pair_t);
  localparam int unsigned VER_PAIR_W = 2 * VER_W;

  typedef logic [1:0][VER_W-1:0] ver_pair_t;

  logic [ADDR_W-1:0] wr_addr;
  logic [ADDR_W-1:0] rd_addr;
  logic              written_q;

  assign wr_addr = rot_pidx[ADDR_W-1:0];
  assign rd_addr = rd_pidx[ADDR_W-1:0];

  // Sample RAMs
  // Antenna 0's word also carries the two NCO versions, which fit in the
  // spare bits of its macros instead of taking macros of their own.
  for (genvar a = 0; a < CFG.num_ant; a++) begin : g_ant
    localparam int unsigned WORD_W = a == 0 ? PAIR_W + VER_PAIR_W : PAIR_W;

    logic [WORD_W-1:0] wr_word;
    logic [WORD_W-1:0] rd_word;

    if (a == 0) begin : g_with_ver
      assign wr_word = {VER_PAIR_W'(rot_ver), PAIR_W'(rot_data[a])};
      assign rd_ver  = ver_pair_t'(rd_word[PAIR_W+:VER_PAIR_W]);
    end else begin : g_samples
      assign wr_word = PAIR_W'(rot_data[a]);
    end

    assign rd_data[a] = ck_derot_pair_t'(rd_word[PAIR_W-1:0]);

    ck_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk    (clk),
        .wr_en  (rot_valid),
        .wr_addr(wr_addr),
        .wr_data(wr_word),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_word)
    );
  end

  // Count write progress
  // The count runs on its own instead of adding one to rot_pidx, whose register already drives
  // every write address pin and has no time left for an adder. Pairs arrive in order from pair
  // zero after reset, so both give the same index.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_next_pidx <= '0;
      written_q    <= 1'b0;
    end else if (rot_valid) begin
      wr_next_pidx <= wr_next_pidx + PIDX_W'(1'b1);
      written_q    <= 1'b1;
    end
  end

  // Assertions
  logic signed [PIDX_W-1:0] keep_lead;
  logic signed [PIDX_W-1:0] read_age;

  assign keep_lead = $signed(rot_pidx - keep_pidx);
  assign read_age  = $signed(wr_next_pidx - rd_pidx);

  if (DEPTH != 2 ** ADDR_W) begin : g_depth_check
    $error("ck_align_buffer: DEPTH must be a power of two");
  end

  assert property (@(posedge clk) disable iff (!rst_n) rot_valid && keep_valid |-> keep_lead < $signed(
      PIDX_W'(DEPTH)
  ))
  else $error("ck_align_buffer: write of pair %0d overruns kept pair %0d", rot_pidx, keep_pidx);

  assert property (@(posedge clk) disable iff (!rst_n) rd_en && written_q |-> read_age <= $signed(
      PIDX_W'(DEPTH)
  ))
  else $error("ck_align_buffer: read of pair %0d that was already overwritten", rd_pidx);

  assert property (@(posedge clk) disable iff (!rst_n) rot_valid && written_q |-> rot_pidx == wr_next_pidx)
  else $error("ck_align_buffer: pair %0d written out of order", rot_pidx);

  assert property (@(posedge clk) disable iff (!rst_n) rot_valid && !written_q |-> rot_pidx == '0)
  else $error("ck_align_buffer: first pair %0d after reset is not pair zero", rot_pidx);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rot_valid) && !$isunknown(rd_en))
  else $error("ck_align_buffer: unknown control input");

endmodule
