module lup_ram_sp #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 32
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     req_i,
  input  logic                     we_i,
  input  logic [$clog2(Depth)-1:0] addr_i,
  input  logic [        Width-1:0] wdata_i,
  output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseFlops = Depth * Width <= FlopMaxBits;

  // macro shapes
  localparam int unsigned TileWidth = 256;
  localparam int unsigned ShallowRows = 64;
  localparam int unsigned DeepRows = 256;
  localparam int unsigned Rows = Depth <= ShallowRows ? ShallowRows : DeepRows;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned Banks = Depth <= DeepRows ? 1 : Depth / DeepRows;
  localparam int unsigned BankWidth = Banks > 1 ? $clog2(Banks) : 1;
  localparam int unsigned BankSlots = 2 ** BankWidth;
  localparam int unsigned Tiles = Width / TileWidth;
  localparam bit Mappable = Width % TileWidth == 0 && (Depth <= DeepRows || Depth % DeepRows == 0);

  if (Depth < 2) begin : g_bad_depth
    $error("lup_ram_sp: Depth must be at least 2, got %0d", Depth);
  end

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else if (Mappable) begin : g_macro
    logic [RowWidth+BankWidth-1:0] addr_full;
    logic [RowWidth-1:0] row;
    logic [BankWidth-1:0] bank;
    logic [Banks-1:0] bank_ce;
    logic [BankSlots-1:0][Width-1:0] bank_rdata;
    logic [Width-1:0] macro_rdata;
    logic [BankWidth-1:0] rd_bank_q;
    logic fresh_q;
    logic [Width-1:0] hold_q;

    assign addr_full = (RowWidth + BankWidth)'(addr_i);
    assign row = addr_full[RowWidth-1:0];
    assign bank = addr_full[RowWidth+:BankWidth];

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      assign bank_ce[b] = req_i && bank == BankWidth'(b);

      for (genvar t = 0; t < Tiles; t++) begin : g_tile
        if (Rows == ShallowRows) begin : g_shallow
          fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_ce[b]),
            .we_in  (we_i),
            .addr_in(row),
            .wd_in  (wdata_i[t*TileWidth+:TileWidth]),
            .rd_out (bank_rdata[b][t*TileWidth+:TileWidth])
          );
        end else begin : g_deep
          fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_ce[b]),
            .we_in  (we_i),
            .addr_in(row),
            .wd_in  (wdata_i[t*TileWidth+:TileWidth]),
            .rd_out (bank_rdata[b][t*TileWidth+:TileWidth])
          );
        end
      end
    end

    // unused bank slots read as zero, so the select never leaves the array
    for (genvar b = Banks; b < BankSlots; b++) begin : g_no_bank
      assign bank_rdata[b] = '0;
    end

    assign macro_rdata = bank_rdata[rd_bank_q];

    // The macro output is reloaded by a write cycle, so the last read word is
    // copied aside on the first write after a read to keep rdata_o held.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fresh_q   <= 1'b1;
        rd_bank_q <= '0;
      end else if (req_i) begin
        fresh_q <= !we_i;
        if (!we_i) begin
          rd_bank_q <= bank;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && we_i && fresh_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata_o = fresh_q ? macro_rdata : hold_q;

  end else begin : g_unmapped
    $error("lup_ram_sp: no macro mapping for Depth %0d x Width %0d", Depth, Width);
  end

  // assertions
  // verilog_format: off
  addr_in_range_a : assert property (@(posedge clk_i)
    req_i |-> {1'b0, addr_i} < (AddrWidth + 1)'(Depth));

  request_known_a : assert property (@(posedge clk_i)
    req_i |-> !$isunknown({we_i, addr_i}));
  // verilog_format: on

endmodule
