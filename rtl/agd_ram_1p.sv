// One-port RAM with registered read, behavioural in simulation and macros in synthesis.
module agd_ram_1p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                en,
    input  logic                we,
    input  logic [AddrBits-1:0] addr,
    input  logic [   Width-1:0] wdata,
    output logic [   Width-1:0] rdata
);

`ifdef SYNTHESIS
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacros = Width * Depth > FlopMaxBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
`ifdef SYNTHESIS

    // MACRO CHOICE
    typedef enum int unsigned {
      Ram64x256,
      Ram128x64,
      Ram256x64,
      Ram256x256
    } macro_e;

    localparam macro_e Macro = (Depth <= 64) ? Ram64x256 :
                               (Depth <= 128) ? Ram128x64 :
                               (Width <= 64) ? Ram256x64 : Ram256x256;
    localparam int unsigned MacroDepth = (Macro == Ram64x256) ? 64 : (Macro == Ram128x64) ? 128 : 256;
    localparam int unsigned MacroWidth = (Macro == Ram64x256 || Macro == Ram256x256) ? 256 : 64;
    localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [  PaddedWidth-1:0]                  wdata_padded;
    logic [MacroAddrBits-1:0]                  macro_addr;
    logic [      RowBits-1:0]                  row;
    logic [         Rows-1:0][PaddedWidth-1:0] row_rdata;
    logic [      RowBits-1:0]                  read_row_q;
    logic                                      read_pending_q;
    logic [        Width-1:0]                  macro_rdata;
    logic [        Width-1:0]                  hold_q;

    assign wdata_padded = PaddedWidth'(wdata);
    assign macro_addr   = MacroAddrBits'(addr);

    if (Rows > 1) begin : g_row
      assign row = RowBits'(addr >> MacroAddrBits);
    end else begin : g_single_row
      assign row = '0;
    end

    // MACRO ARRAY
    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic row_ce;
      assign row_ce = en && (row == RowBits'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_columns
        logic [MacroWidth-1:0] macro_wd;
        logic [MacroWidth-1:0] macro_rd;

        assign macro_wd = wdata_padded[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = macro_rd;

        if (Macro == Ram64x256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wd),
              .rd_out (macro_rd)
          );
        end else if (Macro == Ram128x64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wd),
              .rd_out (macro_rd)
          );
        end else if (Macro == Ram256x64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wd),
              .rd_out (macro_rd)
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wd),
              .rd_out (macro_rd)
          );
        end
      end
    end

    // READ HOLD
    // A macro drives new output after every access, writes included, so the last read
    // value is kept in flops to match the behavioural model.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pending_q <= 1'b0;
        read_row_q <= '0;
      end else begin
        read_pending_q <= en && !we;
        if (en && !we) begin
          read_row_q <= row;
        end
      end
    end

    assign macro_rdata = row_rdata[read_row_q][Width-1:0];

    always_ff @(posedge clk) begin
      if (read_pending_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata = read_pending_q ? macro_rdata : hold_q;
`endif
  end else begin : g_flops

    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata_q <= mem[addr];
        end
      end
    end

    assign rdata = rdata_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (!$isunknown(en));
  assert property (en |-> !$isunknown({we, addr}));
  assert property (en |-> 32'(addr) < Depth);
  assert property (!(en && !we) |=> $stable(rdata));
`endif

endmodule
