// =============================================================================
// pz_ram_sp.sv : single-port RAM wrapper, macros or flops
// =============================================================================

module pz_ram_sp #(
    parameter  int WIDTH      = 22,
    parameter  int DEPTH      = 576,
    parameter  int MACRO_BITS = 4096,
    localparam int ADDR_W     = $clog2(DEPTH)
) (
    input  logic              clk,
    // Reset only disables the checks, because the array is never reset.
    // verilator lint_off SYNCASYNCNET
    input  logic              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ===========================================================================
  // Macro tiling
  // ===========================================================================

  // 64-word macros (21 or 256 bits) for shallow arrays, 2048-word for deep, 256-bit for wide
  localparam int TILE_DEPTH = DEPTH <= 64 ? 64 : DEPTH > 2048 ? 2048 : 256;
  localparam int TILE_WIDTH = DEPTH <= 64 ? (WIDTH < 64 ? 21 : 256) : DEPTH > 2048 ? 39 :
      WIDTH > 128 && DEPTH > 256 ? 256 : 32;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int PAD_W = COLS * TILE_WIDTH;
  localparam int FULL_ADDR_W = ROWS > 1 ? ROW_W + TILE_ADDR_W : TILE_ADDR_W;
  localparam bit USE_MACRO = WIDTH * DEPTH > MACRO_BITS;

  // A wide array whose last 256-bit column would hold 32 bits or fewer takes
  // 256x32 macros there. A pair of 258-bit beats, for example, leaves four
  // bits in its third column, and 256x256 macros would waste nearly all of it.
  localparam int LAST_WIDTH = WIDTH - (COLS - 1) * TILE_WIDTH;
  localparam bit NARROW_LAST = TILE_DEPTH == 256 && TILE_WIDTH == 256 && LAST_WIDTH <= 32;

  // shared by the macro arrays below, unused by a flop array
  // verilator lint_off UNUSEDSIGNAL
  logic [      PAD_W-1:0]            wdata_pad;
  logic [       ROWS-1:0][PAD_W-1:0] row_rdata;
  logic [FULL_ADDR_W-1:0]            addr_pad;
  logic [      ROW_W-1:0]            row;
  // verilator lint_on UNUSEDSIGNAL

  // an array smaller than its tiles leaves address and data narrower
  always_comb begin
    addr_pad             = '0;
    addr_pad[ADDR_W-1:0] = addr;
    wdata_pad            = '0;
    wdata_pad[WIDTH-1:0] = wdata;
  end

  assign row = ROW_W'({1'b0, addr_pad} >> TILE_ADDR_W);

  // Each macro row gates its write enable with its own row select, as it does
  // its chip enable. One enable shared by every macro of an array stayed one
  // net from one flop in synthesis, and it missed the clock at 64 macros.
  if (USE_MACRO && TILE_DEPTH == 256 && TILE_WIDTH == 32) begin : g_256x32
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (en && row == ROW_W'(r)),
            .we_in  (we && row == ROW_W'(r)),
            .addr_in(addr_pad[TILE_ADDR_W-1:0]),
            .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  if (USE_MACRO && TILE_DEPTH == 64 && TILE_WIDTH == 256) begin : g_64x256
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (en && row == ROW_W'(r)),
            .we_in  (we && row == ROW_W'(r)),
            .addr_in(addr_pad[TILE_ADDR_W-1:0]),
            .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  if (USE_MACRO && TILE_DEPTH == 2048) begin : g_2048x39
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en && row == ROW_W'(r)),
            .we_in  (we && row == ROW_W'(r)),
            .addr_in(addr_pad[TILE_ADDR_W-1:0]),
            .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  if (USE_MACRO && TILE_DEPTH == 256 && TILE_WIDTH == 256) begin : g_256x256
    localparam int WIDE_COLS = NARROW_LAST ? COLS - 1 : COLS;
    localparam int NARROW_W = 32;
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < WIDE_COLS; c++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en && row == ROW_W'(r)),
            .we_in  (we && row == ROW_W'(r)),
            .addr_in(addr_pad[TILE_ADDR_W-1:0]),
            .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end

      if (NARROW_LAST) begin : g_narrow
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (en && row == ROW_W'(r)),
            .we_in  (we && row == ROW_W'(r)),
            .addr_in(addr_pad[TILE_ADDR_W-1:0]),
            .wd_in  (wdata_pad[WIDE_COLS*TILE_WIDTH+:NARROW_W]),
            .rd_out (row_rdata[r][WIDE_COLS*TILE_WIDTH+:NARROW_W])
        );
        assign row_rdata[r][PAD_W-1:WIDE_COLS*TILE_WIDTH+NARROW_W] = '0;
      end
    end
  end

  if (USE_MACRO && TILE_DEPTH == 64 && TILE_WIDTH == 21) begin : g_64x21
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (en && row == ROW_W'(r)),
            .we_in  (we && row == ROW_W'(r)),
            .addr_in(addr_pad[TILE_ADDR_W-1:0]),
            .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  if (USE_MACRO) begin : g_macro

    logic [ROW_W-1:0] row_q;

    // row of the last read selects the output
    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_q <= row;
      end
    end

    // pad bits above WIDTH are never read
    // verilator lint_off UNUSEDSIGNAL
    logic [PAD_W-1:0] rdata_pad;
    // verilator lint_on UNUSEDSIGNAL

    // and-or select, so a row index past ROWS reads zero in every model
    always_comb begin
      rdata_pad = '0;
      for (int r = 0; r < ROWS; r++) begin
        rdata_pad |= row_rdata[r] & {PAD_W{row_q == ROW_W'(r)}};
      end
    end
    assign rdata = rdata_pad[WIDTH-1:0];

  end else begin : g_flops

    logic [WIDTH-1:0] mem      [DEPTH];
    logic [WIDTH-1:0] mem_read;

    // and-or select, so an address past DEPTH reads zero in every model
    always_comb begin
      mem_read = '0;
      for (int i = 0; i < DEPTH; i++) begin
        mem_read |= mem[i] & {WIDTH{addr == ADDR_W'(i)}};
      end
    end

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem_read;
        end
      end
    end

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> 32'(addr) < DEPTH);

  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_size
    $error("pz_ram_sp: DEPTH must exceed 1 and WIDTH must be positive");
  end

endmodule
