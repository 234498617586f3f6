// Register file staged set

// Name the registers that the commit check reads
localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 12'h008;
localparam logic [APB_ADDR_W-1:0] ADDR_PKT = 12'h020;
localparam logic [APB_ADDR_W-1:0] ADDR_TIMING0 = 12'h028;
localparam logic [APB_ADDR_W-1:0] ADDR_TIMING1 = 12'h02C;

// Name the table ranges, eight codes a word and sixteen QPSK codes a word
localparam logic [APB_ADDR_W-1:0] ADDR_SHORT_BASE = 12'h400;
localparam logic [APB_ADDR_W-1:0] ADDR_LONG_BASE = 12'h500;
localparam logic [APB_ADDR_W-1:0] ADDR_QPSK_BASE = 12'h600;
localparam logic [APB_ADDR_W-1:0] ADDR_PILOT_BASE = 12'h700;
localparam int unsigned SHORT_BYTES = SHORT_LEN / 2;
localparam int unsigned LONG_BYTES = FFT_N / 2;
localparam int unsigned QPSK_BYTES = FFT_N / 4;
localparam int unsigned PILOT_BYTES = NUM_PILOTS * 4;

// Follow the APB phases of the requester
logic setup_q;
logic waiting_q;
logic setup;
logic access;

assign setup = apb_req.psel && !apb_req.penable;
assign access = apb_req.psel && apb_req.penable;

always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    setup_q <= 1'b0;
    waiting_q <= 1'b0;
  end else begin
    setup_q <= setup;
    waiting_q <= access && !apb_rsp.pready;
  end
end

// Merge write strobes
function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                input logic [APB_DATA_W-1:0] new_value,
                                                input logic [APB_DATA_W/8-1:0] strobe);
  for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
    if (strobe[lane]) begin
      old_value[lane*8+:8] = new_value[lane*8+:8];
    end
  end
  return old_value;
endfunction

// Shadow the staged fields that the commit check reads
logic write;
logic [APB_DATA_W-1:0] pkt_shadow;
logic [APB_DATA_W-1:0] timing0_shadow;
logic [APB_DATA_W-1:0] timing1_shadow;

assign write = access && apb_req.pwrite && apb_rsp.pready;

always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    pkt_shadow <= {6'd0, 10'd8, 8'd0, 4'(BUILT_ANTENNAS), 4'd0};
    timing0_shadow <= {8'd64, 1'b0, 7'd16, 8'd8, 1'b0, 7'd56};
    timing1_shadow <= {6'd0, 10'd480, 4'd0, 12'hFE0};
  end else if (write) begin
    if (apb_req.paddr == ADDR_PKT) begin
      pkt_shadow <= merge(pkt_shadow, apb_req.pwdata, apb_req.pstrb) & 32'h03FF_00F1;
    end
    if (apb_req.paddr == ADDR_TIMING0) begin
      timing0_shadow <= merge(timing0_shadow, apb_req.pwdata, apb_req.pstrb) & 32'hFF7F_FF7F;
    end
    if (apb_req.paddr == ADDR_TIMING1) begin
      timing1_shadow <= merge(timing1_shadow, apb_req.pwdata, apb_req.pstrb) & 32'h03FF_0FFF;
    end
  end
end

// Check the shadow set by the commit rules
logic cp_long;
logic [3:0] ant_mask;
logic [9:0] num_data;
logic [6:0] nc;
logic [7:0] backoff;
logic [6:0] tol;
logic signed [11:0] search_offset;
logic [9:0] search_len;
int period;
int prefix;
logic staged_valid;
logic commit;

assign cp_long = pkt_shadow[0];
assign ant_mask = pkt_shadow[7:4];
assign num_data = pkt_shadow[25:16];
assign nc = timing0_shadow[6:0];
assign backoff = timing0_shadow[15:8];
assign tol = timing0_shadow[22:16];
assign search_offset = timing1_shadow[11:0];
assign search_len = timing1_shadow[25:16];
assign period = cp_long ? 640 : 576;
assign prefix = cp_long ? 128 : 64;

assign staged_valid = num_data != 0 && ant_mask != 0 && (ant_mask & ~BUILT_ANTENNAS) == 0
    && nc >= 1 && nc <= 64 && tol <= 64 && int'(nc) + int'(backoff) <= prefix + 1
    && search_len >= 1 && int'(search_len) <= period - int'(nc) - 2 * int'(tol)
    && int'(search_len) + int'(backoff) + int'(tol) <= period
    && search_offset >= -256 && search_offset <= 255;

assign commit = write && apb_req.paddr == ADDR_COMMIT && apb_req.pstrb[0] && apb_req.pwdata[0];

// Find a write to a table word
function automatic logic in_range(input logic [APB_ADDR_W-1:0] address,
                                  input logic [APB_ADDR_W-1:0] base, input int unsigned bytes);
  return address >= base && 32'(address) < 32'(base) + bytes;
endfunction

logic table_write;

assign table_write = access && apb_req.pwrite && apb_req.paddr[1:0] == 2'b00
    && (in_range(apb_req.paddr, ADDR_SHORT_BASE, SHORT_BYTES)
    || in_range(apb_req.paddr, ADDR_LONG_BASE, LONG_BYTES)
    || in_range(apb_req.paddr, ADDR_QPSK_BASE, QPSK_BYTES)
    || in_range(apb_req.paddr, ADDR_PILOT_BASE, PILOT_BYTES));

// Check a pilot table as the enable rule reads it
function automatic logic pilots_valid(input ck_pilot_table_t table_value);
  logic valid;
  valid = 1'b1;
  for (int entry = 0; entry < NUM_PILOTS; entry++) begin
    logic [BIN_IDX_W-1:0] bin;
    bin = table_value[entry].bin;
    if (bin == 0 || (bin > USED_HALF && bin < FFT_N - USED_HALF)) begin
      valid = 1'b0;
    end
    for (int other = 0; other < entry; other++) begin
      if (table_value[other].bin == bin) begin
        valid = 1'b0;
      end
    end
  end
  return valid;
endfunction
