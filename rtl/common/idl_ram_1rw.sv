module idl_ram_1rw #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned DEPTH = 256,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             powered,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // arrays above this size are built from the platform's SRAM macros
  localparam int unsigned FlopBitsMax = 4096;
`ifdef IDL_RAM_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif
  localparam bit UseMacros = MacroBuild && (WIDTH * DEPTH > FlopBitsMax);

  // macro kinds: one-port, no write mask
  localparam int unsigned Kinds = 2;
  localparam int unsigned Kind2048x39 = 0;
  localparam int unsigned Kind256x256 = 1;

  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      Kind2048x39: return 2048;
      Kind256x256: return 256;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      Kind2048x39: return 39;
      Kind256x256: return 256;
      default: return 0;
    endcase
  endfunction

  // footprint in square microns with a 2 um placement halo on every side
  function automatic int unsigned kind_footprint(input int unsigned kind);
    case (kind)
      Kind2048x39: return 4151;
      Kind256x256: return 3278;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned kind_tiles(input int unsigned kind);
    return ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) *
        ((WIDTH + kind_width(kind) - 1) / kind_width(kind));
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < Kinds; kind++) begin
      if (kind_tiles(kind) * kind_footprint(kind) < kind_tiles(best) * kind_footprint(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  if (UseMacros) begin : g_store
    localparam int unsigned Kind = best_kind();
    localparam int unsigned MacroDepth = kind_depth(Kind);
    localparam int unsigned MacroWidth = kind_width(Kind);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] read_row;
    logic [PadW-1:0] pad_wdata;
    logic [Rows-1:0][PadW-1:0] row_rdata;

    assign macro_addr = MacroAddrW'(addr);
    assign pad_wdata  = PadW'(wdata);

    if (Rows > 1) begin : g_rows
      assign row = RowW'(addr[AddrW-1:MacroAddrW]);

      // the row of the last read steers rdata until the next read, as the macros hold rd_out
      always_ff @(posedge clk) begin
        if (powered && en && !we) begin
          read_row <= row;
        end
      end
    end else begin : g_rows
      assign row = '0;
      assign read_row = '0;
    end

    assign rdata = WIDTH'(row_rdata[read_row]);

`ifndef SYNTHESIS
    // fault injection: the tile of the word applies the flip
    logic [MacroAddrW-1:0] flip_addr;
    logic [RowW-1:0] flip_row;
    logic [PadW-1:0] flip_mask;
    int unsigned flip_count;

    function automatic void flip_bits(input logic [AddrW-1:0] address,
                                      input logic [WIDTH-1:0] mask);
      flip_addr  = MacroAddrW'(address);
      flip_row   = (Rows > 1) ? RowW'(address >> MacroAddrW) : '0;
      flip_mask  = PadW'(mask);
      flip_count = flip_count + 1;
    endfunction
`endif

    // tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic select;

      assign select = powered && en && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Kind == Kind2048x39) begin : g_kind
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_kind
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end

`ifdef IDL_RAM_MACROS
`ifndef SYNTHESIS
        always @(flip_count) begin
          if (flip_row == RowW'(r)) begin
            g_kind.u_macro.flip_bits(flip_addr, flip_mask[c*MacroWidth+:MacroWidth]);
          end
        end
`endif
`endif
      end
    end

  end else begin : g_store
    // behavioural model
    // A word written before the last power-off reads back as noise, because the
    // macros keep nothing once the slice supply is switched off.
    logic [WIDTH-1:0] store[DEPTH];
    logic [DEPTH-1:0] fresh;
    logic was_powered;
    logic [WIDTH-1:0] noise;

`ifdef SYNTHESIS
    assign noise = '0;
`else
    always_comb begin
      noise = WIDTH'({(WIDTH + 31) / 32{$urandom}});
    end
`endif

    // Plain always, not always_ff, because flip_bits writes the array from the testbench.
    always @(posedge clk) begin
      if (powered && en && we) begin
        store[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      was_powered <= powered;
      if (powered && !was_powered) begin
        fresh <= '0;
      end
      if (powered && en && we) begin
        fresh[addr] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (powered && en && !we) begin
        rdata <= fresh[addr] ? store[addr] : noise;
      end
    end

`ifndef SYNTHESIS
    function automatic void flip_bits(input logic [AddrW-1:0] address,
                                      input logic [WIDTH-1:0] mask);
      store[address] = store[address] ^ mask;
    endfunction
`endif
  end

`ifndef SYNTHESIS
  // simulation only: XOR a mask into one stored word
  function automatic void flip_bits(input logic [AddrW-1:0] address, input logic [WIDTH-1:0] mask);
    g_store.flip_bits(address, mask);
  endfunction
`endif

endmodule
