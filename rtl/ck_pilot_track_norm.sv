// Pilot fit normalizer

module ck_pilot_track_norm
  import ck_pkg::*;
#(
    localparam int unsigned BIN_K_W = 10,
    localparam int unsigned CENTRED_W = 14,
    localparam int unsigned SUM_K_W = 13,
    localparam int unsigned INV_W = 18,
    localparam int unsigned INV_SHIFT_W = 5
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  ck_pilot_table_t                   pilot_table,
    output logic                              norm_ready,
    output logic signed     [  CENTRED_W-1:0] centred    [NUM_PILOTS],
    output logic signed     [    SUM_K_W-1:0] sum_k,
    output logic            [      INV_W-1:0] inv,
    output logic            [INV_SHIFT_W-1:0] inv_shift
);

  localparam int unsigned SQUARE_W = 2 * CENTRED_W;
  localparam int unsigned ENERGY_W = 31;
  localparam int unsigned REMAINDER_W = 31;
  localparam int unsigned EXP_BITS = 5;
  localparam int unsigned NORM_TOP = 29;
  localparam int unsigned QUOTIENT_BITS = INV_W;
  localparam int unsigned VALID_DEPTH = MUL_LATENCY + 1;
  localparam logic [REMAINDER_W-1:0] REMAINDER_TOP = 1 << NORM_TOP;
  localparam logic [INV_W-1:0] INV_LOW = 1 << (INV_W - 2);
  localparam logic [INV_W-1:0] INV_HIGH = 1 << (INV_W - 1);
  localparam logic [ENERGY_W-1:0] USABLE_ENERGY = 87040;

  typedef enum logic [2:0] {
    NORM_START  = 3'd0,
    NORM_SUM    = 3'd1,
    NORM_SQUARE = 3'd2,
    NORM_DRAIN  = 3'd3,
    NORM_EXP    = 3'd4,
    NORM_SHIFT  = 3'd5,
    NORM_DIVIDE = 3'd6,
    NORM_DONE   = 3'd7
  } norm_state_e;

  // Read a table bin as a signed bin number
  function automatic logic signed [BIN_K_W-1:0] signed_bin(input logic [BIN_IDX_W-1:0] bin);
    return $signed({bin[BIN_IDX_W-1], bin});
  endfunction

  // Find the position of the leading one
  function automatic logic [EXP_BITS-1:0] leading_one(input logic [ENERGY_W-1:0] value);
    logic [EXP_BITS-1:0] position;
    position = '0;
    for (int unsigned i = 0; i < ENERGY_W; i++) begin
      if (value[i]) begin
        position = EXP_BITS'(i);
      end
    end
    return position;
  endfunction

  norm_state_e state_q;
  ck_pilot_table_t table_q;
  logic [PILOT_IDX_W-1:0] index_q;
  logic [1:0] drain_q;
  logic [EXP_BITS-1:0] step_q;
  logic signed [CENTRED_W-1:0] square_in_q;
  logic [VALID_DEPTH:1] square_valid_q;
  logic signed [SQUARE_W-1:0] square;
  logic [ENERGY_W-1:0] energy_q;
  logic [EXP_BITS-1:0] exponent_q;
  logic [ENERGY_W-1:0] divisor_q;
  logic [REMAINDER_W-1:0] remainder_q;
  logic signed [REMAINDER_W:0] difference_q;
  logic half_q;
  logic [INV_W-1:0] quotient_q;
  logic signed [CENTRED_W-1:0] centred_value;
  logic table_changed;
  logic unused_square_sign;

  assign table_changed = pilot_table != table_q;
  assign centred_value = (CENTRED_W'(signed_bin(table_q[index_q].bin)) <<< 4) - CENTRED_W'(sum_k);

  // Square the centred bins
  ck_mul #(
      .A_W(CENTRED_W),
      .B_W(CENTRED_W)
  ) u_square (
      .clk(clk),
      .a  (square_in_q),
      .b  (square_in_q),
      .p  (square)
  );

  // Step through the sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= NORM_START;
      table_q        <= '0;
      index_q        <= '0;
      drain_q        <= '0;
      step_q         <= '0;
      square_in_q    <= '0;
      square_valid_q <= '0;
      energy_q       <= '0;
      exponent_q     <= '0;
      divisor_q      <= '0;
      remainder_q    <= '0;
      difference_q   <= '0;
      half_q         <= 1'b0;
      quotient_q     <= '0;
      sum_k          <= '0;
      inv            <= '0;
      inv_shift      <= '0;
      norm_ready     <= 1'b0;
      for (int unsigned j = 0; j < NUM_PILOTS; j++) begin
        centred[j] <= '0;
      end
    end else begin
      square_valid_q <= {square_valid_q[VALID_DEPTH-1:1], 1'b0};
      if (square_valid_q[VALID_DEPTH]) begin
        energy_q <= energy_q + ENERGY_W'($unsigned(square));
      end
      if (table_changed) begin
        state_q    <= NORM_START;
        table_q    <= pilot_table;
        norm_ready <= 1'b0;
      end else begin
        case (state_q)
          NORM_START: begin
            index_q <= '0;
            sum_k   <= '0;
            state_q <= NORM_SUM;
          end
          NORM_SUM: begin
            sum_k   <= sum_k + SUM_K_W'(signed_bin(table_q[index_q].bin));
            index_q <= index_q + 1'b1;
            if (index_q == PILOT_IDX_W'(NUM_PILOTS - 1)) begin
              energy_q <= '0;
              state_q  <= NORM_SQUARE;
            end
          end
          NORM_SQUARE: begin
            centred[index_q]  <= centred_value;
            square_in_q       <= centred_value;
            square_valid_q[1] <= 1'b1;
            index_q           <= index_q + 1'b1;
            if (index_q == PILOT_IDX_W'(NUM_PILOTS - 1)) begin
              drain_q <= '0;
              state_q <= NORM_DRAIN;
            end
          end
          NORM_DRAIN: begin
            drain_q <= drain_q + 1'b1;
            if (drain_q == 2'd2) begin
              state_q <= NORM_EXP;
            end
          end
          NORM_EXP: begin
            exponent_q <= leading_one(energy_q);
            state_q    <= NORM_SHIFT;
          end
          NORM_SHIFT: begin
            divisor_q   <= energy_q << (EXP_BITS'(NORM_TOP) - exponent_q);
            remainder_q <= REMAINDER_TOP;
            quotient_q  <= '0;
            step_q      <= '0;
            half_q      <= 1'b0;
            state_q     <= NORM_DIVIDE;
          end
          NORM_DIVIDE: begin
            half_q <= !half_q;
            if (!half_q) begin
              difference_q <= $signed({1'b0, remainder_q}) - $signed({1'b0, divisor_q});
            end else begin
              if (!difference_q[REMAINDER_W]) begin
                quotient_q  <= {quotient_q[INV_W-2:0], 1'b1};
                remainder_q <= difference_q[REMAINDER_W-1:0] << 1;
              end else begin
                quotient_q  <= {quotient_q[INV_W-2:0], 1'b0};
                remainder_q <= remainder_q << 1;
              end
              step_q <= step_q + 1'b1;
              if (step_q == EXP_BITS'(QUOTIENT_BITS - 1)) begin
                state_q <= NORM_DONE;
              end
            end
          end
          NORM_DONE: begin
            if (!norm_ready) begin
              inv        <= quotient_q;
              inv_shift  <= exponent_q - INV_SHIFT_W'(2'd2);
              norm_ready <= 1'b1;
            end
          end
          default: begin
            state_q <= NORM_START;
          end
        endcase
      end
    end
  end

  assign unused_square_sign = square[SQUARE_W-1];

  // Assertions
  ready_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) norm_ready |-> state_q == NORM_DONE);

  // The cleared table after reset, or a table in the middle of its writes,
  // need not hold 16 distinct pilots. Check the range only from the least
  // energy of 16 distinct pilots in the used band.
  quotient_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      norm_ready
  ) && energy_q >= USABLE_ENERGY |-> inv > INV_LOW && inv <= INV_HIGH);

endmodule
