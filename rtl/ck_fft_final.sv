// FFT final combining stage

module ck_fft_final
  import ck_pkg::*;
#(
    parameter type word_t = ck_bin_t,
    parameter type out_pair_t = ck_sample_pair_t
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            in_valid,
    input  logic            in_first,
    input  logic            in_shift,
    input  word_t     [1:0] in_data,
    output out_pair_t       out_data,
    output logic            out_sat
);

  localparam int unsigned DATA_W = $bits(word_t) / 2;
  localparam int unsigned RESULT_W = $bits(out_pair_t) / 4;
  localparam int unsigned SUM_W = DATA_W + 2;
  localparam int unsigned OUT_FRAC = DATA_W - RESULT_W;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [RESULT_W-1:0] out_t;

  localparam sum_t RESULT_MAX = sum_t'((1 << (RESULT_W - 1)) - 1);
  localparam sum_t RESULT_MIN = -sum_t'(1 << (RESULT_W - 1));

  sum_t even_re;
  sum_t even_im;
  sum_t odd_re;
  sum_t odd_im;
  sum_t round_const;
  sum_t [1:0] re_q;
  sum_t [1:0] im_q;
  logic valid_q;
  logic shift_q;
  logic [1:0] bin_sat;

  // Return true when a shifted value fits the output word
  function automatic logic fits(input sum_t value);
    return value >= RESULT_MIN && value <= RESULT_MAX;
  endfunction

  // Shift by the output fraction and the stage bit, then saturate
  function automatic sum_t scaled(input sum_t value, input logic shift);
    return shift ? value >>> (OUT_FRAC + 1) : value >>> OUT_FRAC;
  endfunction

  function automatic out_t limit(input sum_t value);
    if (fits(value)) begin
      return out_t'(value);
    end
    return value[SUM_W-1] ? out_t'(RESULT_MIN) : out_t'(RESULT_MAX);
  endfunction

  // Add the lane spectra with half of the dropped part
  assign even_re = SUM_W'(in_data[0].re);
  assign even_im = SUM_W'(in_data[0].im);
  assign odd_re = SUM_W'(in_data[1].re);
  assign odd_im = SUM_W'(in_data[1].im);
  assign round_const = in_shift ? sum_t'(1) << OUT_FRAC : sum_t'(1) << (OUT_FRAC - 1);

  always_ff @(posedge clk) begin
    re_q[0] <= even_re + odd_re + round_const;
    im_q[0] <= even_im + odd_im + round_const;
    re_q[1] <= even_re - odd_re + round_const;
    im_q[1] <= even_im - odd_im + round_const;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      shift_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
      shift_q <= in_shift;
    end
  end

  // Scale and saturate both bins
  for (genvar bin = 0; bin < 2; bin++) begin : g_bin
    sum_t scaled_re;
    sum_t scaled_im;

    assign scaled_re = scaled(re_q[bin], shift_q);
    assign scaled_im = scaled(im_q[bin], shift_q);
    assign bin_sat[bin] = !fits(scaled_re) || !fits(scaled_im);

    always_ff @(posedge clk) begin
      out_data[bin].re <= limit(scaled_re);
      out_data[bin].im <= limit(scaled_im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sat <= 1'b0;
    end else begin
      out_sat <= valid_q && |bin_sat;
    end
  end

  // Parameter checks
  if (OUT_FRAC < 1) begin : g_width_check
    $error("ck_fft_final: the lane word must be wider than the output");
  end

  // Schedule bit holds while bins are formed
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_first |-> $stable(in_shift))
  else $error("ck_fft_final: shift changed inside a window");

endmodule
