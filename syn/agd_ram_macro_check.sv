// RAM wrappers at shapes that select every macro, for lint and elaboration with SYNTHESIS.
module agd_ram_macro_check (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          en,
    input  logic          we,
    input  logic [   9:0] addr,
    input  logic [1023:0] wdata,
    output logic [1023:0] rdata_xor
);

  // ONE-PORT SHAPES
  localparam int unsigned NumOnePort = 5;
  localparam int unsigned OnePortWidth[NumOnePort] = '{256, 64, 40, 1024, 256};
  localparam int unsigned OnePortDepth[NumOnePort] = '{64, 128, 512, 256, 1024};

  // TWO-PORT SHAPES
  localparam int unsigned NumTwoPort = 3;
  localparam int unsigned TwoPortWidth[NumTwoPort] = '{140, 128, 660};
  localparam int unsigned TwoPortDepth[NumTwoPort] = '{32, 64, 256};

  logic [NumOnePort+NumTwoPort-1:0][1023:0] rdata;

  for (genvar i = 0; i < NumOnePort; i++) begin : g_one_port
    localparam int unsigned W = OnePortWidth[i];
    localparam int unsigned D = OnePortDepth[i];
    localparam int unsigned A = $clog2(D);
    logic [W-1:0] ram_rdata;

    agd_ram_1p #(
        .Width(W),
        .Depth(D)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en),
        .we   (we),
        .addr (addr[A-1:0]),
        .wdata(wdata[W-1:0]),
        .rdata(ram_rdata)
    );

    assign rdata[i] = 1024'(ram_rdata);
  end

  for (genvar i = 0; i < NumTwoPort; i++) begin : g_two_port
    localparam int unsigned W = TwoPortWidth[i];
    localparam int unsigned D = TwoPortDepth[i];
    localparam int unsigned A = $clog2(D);
    logic [W-1:0] ram_rdata;

    agd_ram_1r1w #(
        .Width(W),
        .Depth(D)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .read_en   (en && !we),
        .read_addr (addr[A-1:0]),
        .read_data (ram_rdata),
        .write_en  (en && we),
        .write_addr(A'(addr[9:10-A])),
        .write_data(wdata[W-1:0])
    );

    assign rdata[NumOnePort+i] = 1024'(ram_rdata);
  end

  always_comb begin
    rdata_xor = '0;
    for (int i = 0; i < NumOnePort + NumTwoPort; i++) begin
      rdata_xor ^= rdata[i];
    end
  end

endmodule
