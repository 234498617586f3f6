// Symbol buffer testbench

module ck_out_buffer_tb;
  import ck_pkg::*;

  localparam int unsigned DATA_W = $bits(ck_beat_data_t);

  logic clk;
  logic start;
  logic done;
  logic [127:0] stimulus;
  logic [127:0] result;

  logic rst_n;
  logic enable;
  logic beat_valid;
  ck_axis_beat_t beat;
  logic beat_pkt;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [DATA_W-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [2:0] m_axis_tuser;
  logic drop;
  logic early_end_lost;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Unpack one cycle of stimulus
  assign beat.data = stimulus[DATA_W-1:0];
  assign beat.last = stimulus[80];
  assign beat.user.pkt_first = stimulus[81];
  assign beat.user.pkt_last = stimulus[82];
  assign beat.user.early_end = 1'b0;
  assign beat_pkt = stimulus[83];
  assign beat_valid = stimulus[84];
  assign enable = stimulus[85];
  assign m_axis_tready = stimulus[86];
  assign rst_n = stimulus[87];

  // Pack the outputs of one cycle
  assign result = {
    41'd0, early_end_lost, drop, m_axis_tvalid, m_axis_tuser, m_axis_tlast, m_axis_tdata
  };

  ck_unit_port #(
      .IN_W(128),
      .OUT_W(128),
      .NAME("out_buffer"),
      .MAX_WORDS(70000),
      .TAIL_CYCLES(40),
      .RECORD_AFTER_DRIVE(1'b0)
  ) u_port (
      .clk     (clk),
      .start   (start),
      .stimulus(stimulus),
      .result  (result),
      .done    (done)
  );

  ck_out_buffer u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .beat_valid    (beat_valid),
      .beat          (beat),
      .beat_pkt      (beat_pkt),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .drop          (drop),
      .early_end_lost(early_end_lost)
  );

  // Check AXI4-Stream stability at the port
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("ck_out_buffer_tb: stream changed while stalled");

endmodule
