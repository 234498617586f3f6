// Bin store

module ck_bin_store
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD,
    parameter type bin_t = ck_bin_t,
    parameter type tag_t = ck_tag_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              fft_valid,
    input  logic                              fft_first,
    input  logic                              fft_last,
    input  logic            [ PAIR_IDX_W-1:0] fft_k,
    input  bin_t            [            1:0] fft_data   [CFG.num_ant],
    input  tag_t                              fft_tag,
    input  logic            [      EXP_W-1:0] fft_exp,
    input  logic                              fft_ovf,
    input  ck_pilot_mask_t                    pilot_mask,
    input  ck_pilot_table_t                   pilot_table,
    output logic                              sym_ready,
    output logic                              sym_slot,
    output tag_t                              sym_tag,
    output logic            [      EXP_W-1:0] sym_exp,
    output logic                              sym_ovf,
    output logic                              pil_valid,
    output logic            [PILOT_IDX_W-1:0] pil_index,
    output bin_t                              pil_data   [CFG.num_ant],
    output tag_t                              pil_tag,
    input  logic                              ce_rd_en,
    input  logic                              ce_rd_slot,
    input  logic            [ PAIR_IDX_W-1:0] ce_rd_pair,
    output bin_t            [            1:0] ce_rd_data [CFG.num_ant],
    input  logic                              eq_rd_en,
    input  logic                              eq_rd_slot,
    input  logic            [ PAIR_IDX_W-1:0] eq_rd_pair,
    output bin_t            [            1:0] eq_rd_data [CFG.num_ant]
);

  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned NUM_SLOTS = 2;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_DEPTH = FFT_N / NUM_BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned WORD_W = $bits(bin_t);

  typedef struct packed {
    logic [PILOT_IDX_W-1:0] index;
    tag_t                   tag;
    bin_t [NUM_ANT-1:0]     data;
  } pilot_item_t;

  // Input stage
  logic in_valid;
  logic in_last;
  logic [PAIR_IDX_W-1:0] in_k;
  bin_t [1:0] in_data[NUM_ANT];
  tag_t in_tag;
  logic [EXP_W-1:0] in_exp;
  logic in_ovf;

  // Writer and bank ports
  logic write_slot;
  logic [NUM_SLOTS-1:0] slot_write;
  logic [NUM_SLOTS-1:0] slot_ce_read;
  logic [NUM_SLOTS-1:0] slot_eq_read;
  logic [NUM_SLOTS-1:0] bank_en;
  logic [NUM_SLOTS-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] bank_addr;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] write_addr;
  logic [NUM_BANKS-1:0] write_element;

  // Read stage
  logic ce_read_q;
  logic ce_slot_q;
  logic ce_swap_q;
  logic eq_read_q;
  logic eq_slot_q;
  logic eq_swap_q;

  // Pilot stage
  logic [1:0] pilot_hit;
  logic [1:0][PILOT_IDX_W-1:0] pilot_entry;
  logic [1:0][NUM_PILOTS-1:0] pilot_match;
  logic [1:0] pilot_valid_q;
  pilot_item_t pilot_item_q[2];
  pilot_item_t pilot_out;

  // Framing check
  logic [PAIR_IDX_W-1:0] pair_count;

  // Register the FFT output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_last  <= 1'b0;
    end else begin
      in_valid <= fft_valid;
      in_last  <= fft_valid && fft_last;
    end
  end

  always_ff @(posedge clk) begin
    if (fft_valid) begin
      in_k    <= fft_k;
      in_data <= fft_data;
      in_tag  <= fft_tag;
      in_exp  <= fft_exp;
      in_ovf  <= fft_ovf;
    end
  end

  // Alternate the write slot per symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot <= 1'b0;
    end else if (in_last) begin
      write_slot <= !write_slot;
    end
  end

  // Place element 0 (bin k) and element 1 (bin k+256) in their banks
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      write_element[b] = in_k[0] ^ b[0];
      write_addr[b] = {write_element[b], in_k[PAIR_IDX_W-1:1]};
    end
  end

  // Give each slot to the writer or one reader
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      slot_write[s] = in_valid && write_slot == s[0];
      slot_ce_read[s] = ce_rd_en && ce_rd_slot == s[0];
      slot_eq_read[s] = eq_rd_en && eq_rd_slot == s[0];
      bank_en[s] = slot_write[s] || slot_ce_read[s] || slot_eq_read[s];
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (slot_write[s]) begin
          bank_addr[s][b] = write_addr[b];
        end else if (slot_ce_read[s]) begin
          bank_addr[s][b] = ce_rd_pair;
        end else begin
          bank_addr[s][b] = eq_rd_pair;
        end
      end
    end
  end

  // Keep the slot and bank order of each read
  // Bin 2m sits in bank m[7] and bin 2m+1 in the other bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_read_q <= 1'b0;
      eq_read_q <= 1'b0;
    end else begin
      ce_read_q <= ce_rd_en;
      eq_read_q <= eq_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    ce_slot_q <= ce_rd_slot;
    ce_swap_q <= ce_rd_pair[PAIR_IDX_W-1];
    eq_slot_q <= eq_rd_slot;
    eq_swap_q <= eq_rd_pair[PAIR_IDX_W-1];
  end

  // Bank memories
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_ant
    logic [NUM_SLOTS-1:0][NUM_BANKS-1:0][WORD_W-1:0] bank_rd_data;

    for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
      for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
        ck_ram_1p #(
            .DEPTH(BANK_DEPTH),
            .WIDTH(WORD_W)
        ) u_bank (
            .clk    (clk),
            .en     (bank_en[s]),
            .we     (slot_write[s]),
            .addr   (bank_addr[s][b]),
            .wr_data(in_data[a][write_element[b]]),
            .rd_data(bank_rd_data[s][b])
        );
      end
    end

    // Put the banks back in bin order
    always_ff @(posedge clk) begin
      if (ce_read_q) begin
        ce_rd_data[a][0] <= bank_rd_data[ce_slot_q][ce_swap_q];
        ce_rd_data[a][1] <= bank_rd_data[ce_slot_q][!ce_swap_q];
      end
      if (eq_read_q) begin
        eq_rd_data[a][0] <= bank_rd_data[eq_slot_q][eq_swap_q];
        eq_rd_data[a][1] <= bank_rd_data[eq_slot_q][!eq_swap_q];
      end
    end
  end

  // Report the finished symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_ready <= 1'b0;
    end else begin
      sym_ready <= in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (in_last) begin
      sym_slot <= write_slot;
      sym_tag  <= in_tag;
      sym_exp  <= in_exp;
      sym_ovf  <= in_ovf;
    end
  end

  // Find pilots among the written bins
  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      pilot_hit[e]   = pilot_mask[{e[0], in_k}];
      pilot_entry[e] = '0;
      for (int unsigned j = 0; j < NUM_PILOTS; j++) begin
        pilot_match[e][j] = pilot_table[j].bin == {e[0], in_k};
        if (pilot_match[e][j]) begin
          pilot_entry[e] = pilot_entry[e] | PILOT_IDX_W'(j);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_valid_q <= '0;
    end else begin
      pilot_valid_q <= pilot_hit & {2{in_valid}};
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < 2; e++) begin
      pilot_item_q[e].index <= pilot_entry[e];
      pilot_item_q[e].tag   <= in_tag;
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        pilot_item_q[e].data[a] <= in_data[a][e];
      end
    end
  end

  // Send pilots one per cycle
  ck_chest_pilot_queue #(
      .item_t(pilot_item_t)
  ) u_pilot_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pilot_valid_q),
      .push_item (pilot_item_q),
      .pop_valid (pil_valid),
      .pop_item  (pilot_out)
  );

  assign pil_index = pilot_out.index;
  assign pil_tag   = pilot_out.tag;

  for (genvar a = 0; a < NUM_ANT; a++) begin : g_pilot_data
    assign pil_data[a] = pilot_out.data[a];
  end

  // Count pairs of the symbol for the framing check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_count <= '0;
    end else if (fft_valid) begin
      pair_count <= fft_first ? PAIR_IDX_W'(1'b1) : pair_count + PAIR_IDX_W'(1'b1);
    end
  end

  // A symbol is 256 pairs from first to last
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_valid && fft_last |-> !fft_first && pair_count == PAIR_IDX_W'(PAIRS_PER_SYMBOL - 1))
  else $error("ck_bin_store: symbol without 256 pairs");

  // Readers never meet the writer or each other on a slot
  assert property (@(posedge clk) disable iff (!rst_n)
      ce_rd_en |-> !(in_valid && ce_rd_slot == write_slot))
  else $error("ck_bin_store: channel estimator read meets the writer");

  assert property (@(posedge clk) disable iff (!rst_n)
      eq_rd_en |-> !(in_valid && eq_rd_slot == write_slot))
  else $error("ck_bin_store: equalizer read meets the writer");

  assert property (@(posedge clk) disable iff (!rst_n)
      ce_rd_en && eq_rd_en |-> ce_rd_slot != eq_rd_slot)
  else $error("ck_bin_store: both readers on one slot");

  // Pilot mask and table agree
  for (genvar e = 0; e < 2; e++) begin : g_pilot_check
    assert property (@(posedge clk) disable iff (!rst_n) in_valid && pilot_hit[e] |-> $onehot(
        pilot_match[e]
    ))
    else $error("ck_bin_store: pilot mask and table disagree");
  end

endmodule
