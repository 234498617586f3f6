// Pilot hold queue

module ck_pilot_track_hold
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       pil_valid,
    input  logic     [PILOT_IDX_W-1:0] pil_index,
    input  ck_bin_t                    pil_data        [CFG.num_ant],
    input  ck_tag_t                    pil_tag,
    input  logic                       pilh_valid,
    input  logic     [PILOT_IDX_W-1:0] pilh_index,
    input  ck_chan_t                   pilh_data       [CFG.num_ant],
    input  logic                       chest_corr_valid,
    output logic                       held_valid,
    output ck_tag_t                    held_tag,
    output logic     [PILOT_IDX_W-1:0] held_index,
    output ck_bin_t                    held_data       [CFG.num_ant],
    output ck_chan_t                   held_chan       [CFG.num_ant]
);

  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned HOLD_COUNT_W = PILOT_IDX_W + 1;

  typedef struct packed {
    ck_tag_t                   tag;
    logic [PILOT_IDX_W-1:0]    index;
    ck_bin_t [CFG.num_ant-1:0] data;
  } held_pilot_t;

  ck_chan_t estimate_q[NUM_PILOTS][NUM_ANT];
  logic long_pilot;
  logic data_arrival;
  logic [NUM_PILOTS-1:0] estimate_seen_q;
  logic chest_arrived_q;
  logic set_complete;
  logic [PILOT_IDX_W-1:0] hold_write_q;
  logic [PILOT_IDX_W-1:0] hold_read_q;
  logic [HOLD_COUNT_W-1:0] hold_count_q;
  logic hold_release;
  held_pilot_t hold_in;
  held_pilot_t held;

  // Keep the pilot estimates
  always_ff @(posedge clk) begin
    if (pilh_valid) begin
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        estimate_q[pilh_index][a] <= pilh_data[a];
      end
    end
  end

  // Hold data pilots until the packet's estimates are complete
  // A pilot of a long symbol starts the next packet's estimate set and drops
  // data pilots that never saw theirs.
  assign long_pilot   = pil_valid && pil_tag.kind != CK_KIND_DATA;
  assign data_arrival = pil_valid && pil_tag.kind == CK_KIND_DATA;
  assign set_complete = &estimate_seen_q && chest_arrived_q;
  assign hold_release = set_complete && hold_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_seen_q <= '0;
      chest_arrived_q <= 1'b0;
      hold_write_q    <= '0;
      hold_read_q     <= '0;
      hold_count_q    <= '0;
      held_valid      <= 1'b0;
    end else begin
      held_valid <= hold_release && !long_pilot;
      if (long_pilot) begin
        estimate_seen_q <= '0;
        chest_arrived_q <= 1'b0;
        hold_read_q     <= hold_write_q;
        hold_count_q    <= '0;
      end else begin
        if (hold_release) begin
          hold_read_q <= hold_read_q + 1'b1;
        end
        if (data_arrival && !hold_release) begin
          hold_count_q <= hold_count_q + 1'b1;
        end else if (!data_arrival && hold_release) begin
          hold_count_q <= hold_count_q - 1'b1;
        end
      end
      if (data_arrival) begin
        hold_write_q <= hold_write_q + 1'b1;
      end
      if (pilh_valid) begin
        estimate_seen_q[pilh_index] <= 1'b1;
      end
      if (chest_corr_valid) begin
        chest_arrived_q <= 1'b1;
      end
    end
  end

  always_comb begin
    hold_in.tag   = pil_tag;
    hold_in.index = pil_index;
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      hold_in.data[a] = pil_data[a];
    end
  end

  ck_ram_1r1w #(
      .DEPTH(NUM_PILOTS),
      .WIDTH($bits(held_pilot_t))
  ) u_hold (
      .clk    (clk),
      .wr_en  (data_arrival),
      .wr_addr(hold_write_q),
      .wr_data(hold_in),
      .rd_en  (hold_release),
      .rd_addr(hold_read_q),
      .rd_data(held)
  );

  // Pair the released pilot with its estimates
  assign held_tag   = held.tag;
  assign held_index = held.index;

  always_comb begin
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      held_data[a] = held.data[a];
      held_chan[a] = estimate_q[held.index][a];
    end
  end

  // Assertions
  hold_queue_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_arrival |-> hold_count_q != HOLD_COUNT_W'(NUM_PILOTS) || hold_release);

  estimates_before_release :
  assert property (@(posedge clk) disable iff (!rst_n) hold_release |-> !pilh_valid);

endmodule
