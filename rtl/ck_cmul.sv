// Pipelined complex multiplier

module ck_cmul
  import ck_arith_pkg::*;
#(
    parameter int unsigned A_W = 16,
    parameter int unsigned B_W = 16
) (
    input  logic                    clk,
    input  logic                    conj_b,
    input  logic signed [  A_W-1:0] a_re,
    input  logic signed [  A_W-1:0] a_im,
    input  logic signed [  B_W-1:0] b_re,
    input  logic signed [  B_W-1:0] b_im,
    output logic signed [A_W+B_W:0] p_re,
    output logic signed [A_W+B_W:0] p_im
);

  localparam int unsigned PROD_W = A_W + B_W;

  logic signed [PROD_W-1:0] re_re;
  logic signed [PROD_W-1:0] im_im;
  logic signed [PROD_W-1:0] re_im;
  logic signed [PROD_W-1:0] im_re;
  logic [1:0] conj_q;
  logic [PROD_W:0] sum_re;
  logic [PROD_W:0] sum_im;

  // Multiply the four cross terms
  ck_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_mul_re_re (
      .clk(clk),
      .a  (a_re),
      .b  (b_re),
      .p  (re_re)
  );

  ck_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_mul_im_im (
      .clk(clk),
      .a  (a_im),
      .b  (b_im),
      .p  (im_im)
  );

  ck_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_mul_re_im (
      .clk(clk),
      .a  (a_re),
      .b  (b_im),
      .p  (re_im)
  );

  ck_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_mul_im_re (
      .clk(clk),
      .a  (a_im),
      .b  (b_re),
      .p  (im_re)
  );

  // Delay the conjugate select beside the products
  always_ff @(posedge clk) begin
    conj_q <= {conj_q[0], conj_b};
  end

  // Combine the products
  // The conjugate flips the sign of both terms that hold b_im. A difference
  // adds the inverted term with a carry in, so that no mux follows the add.
  always_comb begin
    logic [ADD_MAX_W-1:0] im_im_wide;
    logic [ADD_MAX_W-1:0] re_im_wide;
    im_im_wide = ADD_MAX_W'(im_im);
    re_im_wide = ADD_MAX_W'(re_im);
    sum_re = (PROD_W + 1)
        '(fast_add(ADD_MAX_W'(re_re), conj_q[1] ? im_im_wide : ~im_im_wide, !conj_q[1]));
    sum_im = (PROD_W + 1)
        '(fast_add(ADD_MAX_W'(im_re), conj_q[1] ? ~re_im_wide : re_im_wide, conj_q[1]));
  end

  always_ff @(posedge clk) begin
    p_re <= $signed(sum_re);
    p_im <= $signed(sum_im);
  end

  // Parameter checks
  if (PROD_W + 1 > ADD_MAX_W) begin : g_product_check
    $error("ck_cmul: the product is wider than the shared adder");
  end

endmodule
