// FFT twiddle rotation

module ck_fft_rotate
  import ck_pkg::*;
#(
    parameter int unsigned STAGE = 1,
    parameter type word_t = ck_bin_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic  [PAIR_IDX_W-1:0] in_index,
    input  word_t [           1:0] in_data,
    output word_t [           1:0] out_data,
    output logic                   out_sat
);

  localparam int unsigned DATA_W = $bits(word_t) / 2;
  localparam int unsigned TW_W = 18;
  localparam int unsigned TW_FRAC = 16;
  localparam int unsigned EXPONENT_W = FFT_LOG2;
  localparam int unsigned PRODUCT_W = DATA_W + TW_W + 1;
  localparam int unsigned KEPT_W = PRODUCT_W - TW_FRAC + 1;
  localparam bit FINAL = STAGE == FFT_LOG2 - 2;
  localparam int unsigned HIGH = FFT_LOG2 - 1 - STAGE;
  localparam int unsigned MULT_DELAY = CMUL_LATENCY + 2;

  typedef logic signed [DATA_W-1:0] data_t;
  typedef logic signed [KEPT_W-1:0] kept_t;
  typedef logic signed [KEPT_W:0] wide_t;

  localparam kept_t DATA_MAX = kept_t'((1 << (DATA_W - 1)) - 1);
  localparam kept_t DATA_MIN = -kept_t'(1 << (DATA_W - 1));

  logic [EXPONENT_W-1:0] exponent_d;
  logic [EXPONENT_W-1:0] exponent_q;
  logic signed [TW_W-1:0] tw_re_d;
  logic signed [TW_W-1:0] tw_im_d;
  logic signed [TW_W-1:0] tw_re_q;
  logic signed [TW_W-1:0] tw_im_q;
  word_t [1:0] data_q;
  word_t [1:0] data_qq;
  logic [MULT_DELAY-1:0] valid_line;
  logic [1:0] lane_sat;

  // Return true when a value fits the lane word
  function automatic logic fits(input kept_t value);
    return value >= DATA_MIN && value <= DATA_MAX;
  endfunction

  // Round half up by the twiddle fraction and saturate
  function automatic data_t limit(input kept_t value);
    if (fits(value)) begin
      return data_t'(value);
    end
    return value[KEPT_W-1] ? data_t'(DATA_MIN) : data_t'(DATA_MAX);
  endfunction

  // Form the twiddle exponent of the position
  if (FINAL) begin : g_final_exponent
    always_comb begin
      exponent_d = '0;
      for (int unsigned i = 0; i < PAIR_IDX_W; i++) begin
        exponent_d[i] = in_index[PAIR_IDX_W-1-i];
      end
    end
  end else begin : g_block_exponent
    logic [HIGH-2:0] low;
    logic [1:0] group;
    logic [HIGH:0] product;

    // The group is the two bits above the low part, read in reverse
    assign low   = in_index[HIGH-2:0];
    assign group = {in_index[HIGH-1], in_index[HIGH]};

    always_comb begin
      case (group)
        2'd0: product = '0;
        2'd1: product = (HIGH + 1)'(low);
        2'd2: product = (HIGH + 1)'(low) << 1;
        default: product = (HIGH + 1)'(low) + ((HIGH + 1)'(low) << 1);
      endcase
    end

    assign exponent_d = EXPONENT_W'(product) << (FFT_LOG2 - 1 - HIGH);
  end

  // Register the exponent, then the table entry
  always_ff @(posedge clk) begin
    exponent_q <= exponent_d;
    tw_re_q    <= tw_re_d;
    tw_im_q    <= tw_im_d;
    data_q     <= in_data;
    data_qq    <= data_q;
  end

  ck_fft_twiddle_rom u_twiddle (
      .exponent(exponent_q),
      .tw_re   (tw_re_d),
      .tw_im   (tw_im_d)
  );

  // Track valid positions through the multiply
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[MULT_DELAY-2:0], in_valid};
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    if (FINAL && lane == 0) begin : g_wait
      word_t [CMUL_LATENCY-1:0] line;

      // Wait beside the other lane's multiply
      always_ff @(posedge clk) begin
        line[0] <= data_qq[lane];
        for (int unsigned i = 1; i < CMUL_LATENCY; i++) begin
          line[i] <= line[i-1];
        end
      end

      always_ff @(posedge clk) begin
        out_data[lane] <= line[CMUL_LATENCY-1];
      end

      assign lane_sat[lane] = 1'b0;

    end else begin : g_multiply
      logic signed [PRODUCT_W-1:0] product_re;
      logic signed [PRODUCT_W-1:0] product_im;
      wide_t top_re;
      wide_t top_im;
      kept_t rounded_re;
      kept_t rounded_im;

      // Multiply by the twiddle
      ck_cmul #(
          .A_W(DATA_W),
          .B_W(TW_W)
      ) u_cmul (
          .clk   (clk),
          .conj_b(1'b0),
          .a_re  (data_qq[lane].re),
          .a_im  (data_qq[lane].im),
          .b_re  (tw_re_q),
          .b_im  (tw_im_q),
          .p_re  (product_re),
          .p_im  (product_im)
      );

      // Add half an LSB at the fraction's top bit and drop the fraction
      assign top_re = wide_t'(product_re >>> (TW_FRAC - 1));
      assign top_im = wide_t'(product_im >>> (TW_FRAC - 1));
      assign rounded_re = kept_t'((top_re + wide_t'(1)) >>> 1);
      assign rounded_im = kept_t'((top_im + wide_t'(1)) >>> 1);

      always_ff @(posedge clk) begin
        out_data[lane].re <= limit(rounded_re);
        out_data[lane].im <= limit(rounded_im);
      end

      assign lane_sat[lane] = !fits(rounded_re) || !fits(rounded_im);
    end
  end

  // Register the saturation strobe beside the product
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sat <= 1'b0;
    end else begin
      out_sat <= valid_line[MULT_DELAY-1] && |lane_sat;
    end
  end

  // Parameter checks
  if (STAGE != 1 && STAGE != 3 && STAGE != 5 && !FINAL) begin : g_stage_check
    $error("ck_fft_rotate: STAGE must be 1, 3, 5 or the last lane stage");
  end

  if (CMUL_LATENCY + 3 != 6) begin : g_latency_check
    $error("ck_fft_rotate: the documented rotation latency assumes CMUL_LATENCY 3");
  end

  // Block exponents stay inside the table's used range
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !FINAL |-> exponent_d < EXPONENT_W'(FFT_N / 4 * 3))
  else $error("ck_fft_rotate: exponent %0d out of range", exponent_d);

endmodule
