module idl_ram_1r1w #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned DEPTH = 256,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             powered,
    input  logic             ren,
    input  logic [AddrW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input  logic             wen,
    input  logic [AddrW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata
);

  // arrays above this size are built from the platform's register file macros
  localparam int unsigned FlopBitsMax = 4096;
`ifdef IDL_RAM_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif
  localparam bit UseMacros = MacroBuild && (WIDTH * DEPTH > FlopBitsMax);

  // macro kinds: one read and one write port
  localparam int unsigned Kinds = 3;
  localparam int unsigned Kind128x64 = 0;
  localparam int unsigned Kind64x64 = 1;
  localparam int unsigned Kind32x46 = 2;

  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      Kind128x64: return 128;
      Kind64x64: return 64;
      Kind32x46: return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      Kind128x64: return 64;
      Kind64x64: return 64;
      Kind32x46: return 46;
      default: return 0;
    endcase
  endfunction

  // footprint in square microns with a 2 um placement halo on every side
  function automatic int unsigned kind_footprint(input int unsigned kind);
    case (kind)
      Kind128x64: return 465;
      Kind64x64: return 396;
      Kind32x46: return 210;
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

    logic [MacroAddrW-1:0] macro_raddr;
    logic [MacroAddrW-1:0] macro_waddr;
    logic [RowW-1:0] read_select;
    logic [RowW-1:0] write_select;
    logic [RowW-1:0] read_row;
    logic [PadW-1:0] pad_wdata;
    logic [Rows-1:0][PadW-1:0] row_rdata;

    assign macro_raddr = MacroAddrW'(raddr);
    assign macro_waddr = MacroAddrW'(waddr);
    assign pad_wdata   = PadW'(wdata);

    if (Rows > 1) begin : g_rows
      assign read_select  = RowW'(raddr[AddrW-1:MacroAddrW]);
      assign write_select = RowW'(waddr[AddrW-1:MacroAddrW]);

      // the row of the last read steers rdata until the next read, as the macros hold rdata_out
      always_ff @(posedge clk) begin
        if (powered && ren) begin
          read_row <= read_select;
        end
      end
    end else begin : g_rows
      assign read_select = '0;
      assign write_select = '0;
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
      logic read;
      logic write;

      assign read  = powered && ren && (read_select == RowW'(r));
      assign write = powered && wen && (write_select == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Kind == Kind128x64) begin : g_kind
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (read),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk),
              .wen_in   (write),
              .waddr_in (macro_waddr),
              .wdata_in (pad_wdata[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end else if (Kind == Kind64x64) begin : g_kind
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (read),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk),
              .wen_in   (write),
              .waddr_in (macro_waddr),
              .wdata_in (pad_wdata[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end else begin : g_kind
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (read),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk),
              .wen_in   (write),
              .waddr_in (macro_waddr),
              .wdata_in (pad_wdata[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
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
    // A read of the address being written returns the old word, as the register
    // file macros do, so callers forward the new row themselves.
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
      if (powered && wen) begin
        store[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      was_powered <= powered;
      if (powered && !was_powered) begin
        fresh <= '0;
      end
      if (powered && wen) begin
        fresh[waddr] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (powered && ren) begin
        rdata <= fresh[raddr] ? store[raddr] : noise;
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
