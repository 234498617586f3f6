// Cut packet end testbench

module ck_cut_end_tb
  import ck_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              enable,
    input  logic                              seq_abort,
    input  logic [1:0]                        cut,
    input  logic [SYM_CNT_W-1:0]              cut_data0,
    input  logic [SYM_CNT_W-1:0]              cut_data1,
    input  logic                              beat_valid,
    input  logic [15:0]                       beat_value,
    input  logic                              beat_last,
    input  logic                              beat_first,
    input  logic                              beat_pkt_last,
    input  logic                              beat_pkt,
    output logic                              m_axis_tvalid,
    input  logic                              m_axis_tready,
    output logic [$bits(ck_beat_data_t)-1:0]  m_axis_tdata,
    output logic                              m_axis_tlast,
    output logic [$bits(ck_beat_user_t)-1:0]  m_axis_tuser,
    output logic                              drop,
    output logic                              early_end_lost,
    output logic                              end_now,
    output logic [1:0]                        lost
);

  ck_axis_beat_t beat;
  logic [1:0][SYM_CNT_W-1:0] cut_data;

  // Build the equalizer's beat
  always_comb begin
    beat = '0;
    beat.data[0].i = beat_value;
    beat.last = beat_last;
    beat.user.pkt_first = beat_first;
    beat.user.pkt_last = beat_pkt_last;
  end

  assign cut_data[0] = cut_data0;
  assign cut_data[1] = cut_data1;

  ck_cut_end u_cut_end (
      .clk       (clk),
      .rst_n     (rst_n),
      .seq_abort (seq_abort),
      .cut       (cut),
      .cut_data  (cut_data),
      .beat_valid(beat_valid),
      .beat_first(beat_first),
      .beat_last (beat_last),
      .beat_pkt  (beat_pkt),
      .end_now   (end_now),
      .lost      (lost)
  );

  ck_out_buffer u_out_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable && !end_now),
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

endmodule
