// RAM with one read and one write port, registered read, macros in synthesis.
module agd_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                read_en,
    input  logic [AddrBits-1:0] read_addr,
    output logic [   Width-1:0] read_data,
    input  logic                write_en,
    input  logic [AddrBits-1:0] write_addr,
    input  logic [   Width-1:0] write_data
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
      Regfile32x46,
      Regfile64x64,
      Regfile128x64
    } macro_e;

    localparam macro_e Macro = (Depth <= 32) ? Regfile32x46 :
                               (Depth <= 64) ? Regfile64x64 : Regfile128x64;
    localparam int unsigned MacroDepth = (Macro == Regfile32x46) ? 32 : (Macro == Regfile64x64) ? 64 : 128;
    localparam int unsigned MacroWidth = (Macro == Regfile32x46) ? 46 : 64;
    localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [  PaddedWidth-1:0]                  wdata_padded;
    logic [MacroAddrBits-1:0]                  macro_raddr;
    logic [MacroAddrBits-1:0]                  macro_waddr;
    logic [      RowBits-1:0]                  read_row;
    logic [      RowBits-1:0]                  write_row;
    logic [         Rows-1:0][PaddedWidth-1:0] row_rdata;
    logic [      RowBits-1:0]                  read_row_q;
    logic                                      read_pending_q;
    logic [        Width-1:0]                  macro_rdata;
    logic [        Width-1:0]                  hold_q;

    assign wdata_padded = PaddedWidth'(write_data);
    assign macro_raddr  = MacroAddrBits'(read_addr);
    assign macro_waddr  = MacroAddrBits'(write_addr);

    if (Rows > 1) begin : g_row
      assign read_row  = RowBits'(read_addr >> MacroAddrBits);
      assign write_row = RowBits'(write_addr >> MacroAddrBits);
    end else begin : g_single_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // MACRO ARRAY
    // The fake regfiles make no promise for a read and a write of one address in one cycle,
    // while the behavioural model returns the old data. Users must not rely on either.
    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic row_ren;
      logic row_wen;
      assign row_ren = read_en && (read_row == RowBits'(r));
      assign row_wen = write_en && (write_row == RowBits'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_columns
        logic [MacroWidth-1:0] macro_wd;
        logic [MacroWidth-1:0] macro_rd;

        assign macro_wd = wdata_padded[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = macro_rd;

        if (Macro == Regfile32x46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_raddr),
              .rdata_out(macro_rd),
              .wen_in   (row_wen),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wd),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (Macro == Regfile64x64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_raddr),
              .rdata_out(macro_rd),
              .wen_in   (row_wen),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wd),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_raddr),
              .rdata_out(macro_rd),
              .wen_in   (row_wen),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wd),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end

    // READ HOLD
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pending_q <= 1'b0;
        read_row_q <= '0;
      end else begin
        read_pending_q <= read_en;
        if (read_en) begin
          read_row_q <= read_row;
        end
      end
    end

    assign macro_rdata = row_rdata[read_row_q][Width-1:0];

    always_ff @(posedge clk) begin
      if (read_pending_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign read_data = read_pending_q ? macro_rdata : hold_q;
`endif
  end else begin : g_flops

    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (write_en) begin
        mem[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_data_q <= mem[read_addr];
      end
    end

    assign read_data = read_data_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (!$isunknown({read_en, write_en}));
  assert property (read_en |-> !$isunknown(read_addr) && 32'(read_addr) < Depth);
  assert property (write_en |-> !$isunknown(write_addr) && 32'(write_addr) < Depth);
  assert property (!read_en |=> $stable(read_data));
`endif

endmodule
