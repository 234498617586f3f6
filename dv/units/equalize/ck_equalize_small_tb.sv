// Equalizer harness, one antenna and a slower channel port

module ck_equalize_small_tb (
    input  logic        clk,
    input  logic        start,
    input  logic [31:0] num_cycles,
    output logic        done
);

  ck_equalize_tb #(
      .NUM_ANT      (1),
      .CH_RD_LATENCY(3)
  ) u_tb (
      .clk       (clk),
      .start     (start),
      .num_cycles(num_cycles),
      .done      (done)
  );

endmodule
