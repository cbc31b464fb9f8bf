// Simulation models of the ASAP7 fake memory macros that the RAM wrappers select.

// One-port RAM core behind the fakeram models
module agd_gate_ram_1p #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrBits = $clog2(Depth)
) (
    input  logic                clk,
    input  logic                ce_in,
    input  logic                we_in,
    input  logic [AddrBits-1:0] addr_in,
    input  logic [   Width-1:0] wd_in,
    output logic [   Width-1:0] rd_out
);

  logic [Width-1:0] mem[Depth];

  // The output after a write is left unknown, because the wrappers must take read data
  // from the cycle after a read only.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

// Register file core behind the fakeregfile models
module agd_gate_regfile #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrBits = $clog2(Depth)
) (
    input  logic                rclk,
    input  logic                wclk,
    input  logic                ren_in,
    input  logic [AddrBits-1:0] raddr_in,
    output logic [   Width-1:0] rdata_out,
    input  logic                wen_in,
    input  logic [AddrBits-1:0] waddr_in,
    input  logic [   Width-1:0] wdata_in,
    input  logic [   Width-1:0] wmask_in
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // A read of the address written in the same cycle returns unknown data, since the macro
  // makes no promise for it.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && raddr_in == waddr_in) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule

// MACRO NAMES
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  agd_gate_ram_1p #(
      .Width(256),
      .Depth(64)
  ) u_ram (
      .*
  );
endmodule

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  agd_gate_ram_1p #(
      .Width(64),
      .Depth(128)
  ) u_ram (
      .*
  );
endmodule

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  agd_gate_ram_1p #(
      .Width(64),
      .Depth(256)
  ) u_ram (
      .*
  );
endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  agd_gate_ram_1p #(
      .Width(256),
      .Depth(256)
  ) u_ram (
      .*
  );
endmodule

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);
  agd_gate_regfile #(
      .Width(46),
      .Depth(32)
  ) u_regfile (
      .*
  );
endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
  agd_gate_regfile #(
      .Width(64),
      .Depth(64)
  ) u_regfile (
      .*
  );
endmodule

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
  agd_gate_regfile #(
      .Width(64),
      .Depth(128)
  ) u_regfile (
      .*
  );
endmodule
