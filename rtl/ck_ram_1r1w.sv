// One-read one-write RAM wrapper

module ck_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;

  // Macro kinds: 0 fakeregfile_128x64, 1 fakeregfile_64x64, 2 fakeregfile_32x46
  localparam int unsigned NUM_KINDS = 3;
  localparam int unsigned KIND_DEPTH[NUM_KINDS] = '{128, 64, 32};
  localparam int unsigned KIND_WIDTH[NUM_KINDS] = '{64, 64, 46};
  localparam int unsigned KIND_AREA[NUM_KINDS] = '{275, 229, 82};

  function automatic int unsigned tiles_of(input int unsigned tile_depth,
                                           input int unsigned tile_width);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width);
  endfunction

  // Pick the macro kind of least area in whole square microns, then of fewest tiles
  function automatic int unsigned best_kind();
    int unsigned best;
    int unsigned best_area;
    int unsigned best_tiles;
    best = 0;
    best_tiles = tiles_of(KIND_DEPTH[0], KIND_WIDTH[0]);
    best_area = best_tiles * KIND_AREA[0];
    for (int unsigned kind = 1; kind < NUM_KINDS; kind++) begin
      int unsigned tiles;
      tiles = tiles_of(KIND_DEPTH[kind], KIND_WIDTH[kind]);
      if (tiles * KIND_AREA[kind] < best_area
          || (tiles * KIND_AREA[kind] == best_area && tiles < best_tiles)) begin
        best = kind;
        best_area = tiles * KIND_AREA[kind];
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Write
    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    // Read the word before any write of this cycle
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end else begin : g_macros
    localparam int unsigned KIND = best_kind();
    localparam int unsigned TILE_DEPTH = KIND_DEPTH[KIND];
    localparam int unsigned TILE_WIDTH = KIND_WIDTH[KIND];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_ADDR_W = TILE_ADDR_W + ROW_W;

    logic [WIDE_ADDR_W-1:0] wr_addr_wide;
    logic [WIDE_ADDR_W-1:0] rd_addr_wide;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] rd_row_q;
    logic [COLS*TILE_WIDTH-1:0] wr_data_wide;
    logic [COLS*TILE_WIDTH-1:0] rd_data_rows[2**ROW_W];

    // Split addresses into tile row and tile address
    always_comb begin
      wr_addr_wide = '0;
      wr_addr_wide[$clog2(DEPTH)-1:0] = wr_addr;
      rd_addr_wide = '0;
      rd_addr_wide[$clog2(DEPTH)-1:0] = rd_addr;
    end

    assign wr_row = wr_addr_wide[WIDE_ADDR_W-1:TILE_ADDR_W];
    assign rd_row = rd_addr_wide[WIDE_ADDR_W-1:TILE_ADDR_W];

    // Pad the data to whole tiles
    always_comb begin
      wr_data_wide = '0;
      wr_data_wide[WIDTH-1:0] = wr_data;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_wen;
      logic tile_ren;

      assign tile_wen = wr_en && wr_row == ROW_W'(unsigned'(r));
      assign tile_ren = rd_en && rd_row == ROW_W'(unsigned'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == 0) begin : g_128x64
          fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (rd_addr_wide[TILE_ADDR_W-1:0]),
              .rdata_out(rd_data_rows[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (tile_wen),
              .waddr_in (wr_addr_wide[TILE_ADDR_W-1:0]),
              .wdata_in (wr_data_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (rd_addr_wide[TILE_ADDR_W-1:0]),
              .rdata_out(rd_data_rows[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (tile_wen),
              .waddr_in (wr_addr_wide[TILE_ADDR_W-1:0]),
              .wdata_in (wr_data_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (rd_addr_wide[TILE_ADDR_W-1:0]),
              .rdata_out(rd_data_rows[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (tile_wen),
              .waddr_in (wr_addr_wide[TILE_ADDR_W-1:0]),
              .wdata_in (wr_data_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end
      end
    end

    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_absent_row
      assign rd_data_rows[r] = '0;
    end

    // Select the row that was read
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data = rd_data_rows[rd_row_q][WIDTH-1:0];
  end

  // Parameter checks
  if (DEPTH < 2) begin : g_depth_check
    $error("ck_ram_1r1w: DEPTH must be at least 2");
  end

  // Addresses stay inside the array
  assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("ck_ram_1r1w: write address %0d out of range", wr_addr);

  assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("ck_ram_1r1w: read address %0d out of range", rd_addr);

endmodule
