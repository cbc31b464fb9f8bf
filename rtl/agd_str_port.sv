// AXI4-Stream port: one stream beat per VC 7 message in each direction.
module agd_str_port
  import agd_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The stream message layout is the same at every link width.
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    // verilator lint_on UNUSEDPARAM
    parameter type str_req_t = agd_str_req_t,
    parameter type str_rsp_t = agd_str_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Local stream source and sink
    input  str_req_t str_tx_req,
    output str_rsp_t str_tx_rsp,
    output str_req_t str_rx_req,
    input  str_rsp_t str_rx_rsp,

    // Packer and receive buffer of VC 7
    output logic     tx_msg_valid,
    input  logic     tx_msg_ready,
    output agd_msg_t tx_msg,
    input  logic     rx_msg_valid,
    output logic     rx_msg_ready,
    input  agd_msg_t rx_msg,

    // Quiesce
    input  logic quiesce_req,
    output logic stack_quiesce_req,
    input  logic stack_quiesce_ack,
    output logic quiesced
);

  localparam int unsigned DataSlots = AxiDataBits / SlotBits;
  localparam int unsigned RxBits = $bits(str_req_t);

  logic active_q;

  // Low in reset, so no ready is raised while the logic behind it is in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // TRANSMIT
  logic tx_ready;
  logic tx_take;
  logic tx_valid_q;
  agd_msg_t tx_msg_q;
  agd_str_hdr_t tx_hdr;

  // A beat waiting when the stack sees quiesce_req is still taken, and nothing after it.
  logic quiesce_q;
  logic owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 1'b1;
    end else if (!quiesce_q) begin
      owed_q <= 1'b1;
    end else if (!str_tx_req.tvalid || tx_take) begin
      owed_q <= 1'b0;
    end
  end

  assign tx_ready = active_q && enable && (!quiesce_q || owed_q) && tx_msg_ready;
  assign tx_take  = str_tx_req.tvalid && tx_ready;

  always_comb begin
    str_tx_rsp = '0;
    str_tx_rsp.tready = tx_ready;
  end

  always_comb begin
    tx_hdr = '0;
    tx_hdr.keep = 64'(str_tx_req.tkeep);
    tx_hdr.user = 32'(str_tx_req.tuser);
    tx_hdr.last = str_tx_req.tlast;
  end

  // A beat is only taken while tx_msg_ready is high, so a held beat always leaves in the
  // same cycle and one register is enough for a beat per cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_q <= 1'b0;
    end else if (tx_take) begin
      tx_valid_q <= 1'b1;
    end else if (tx_msg_ready) begin
      tx_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tx_take) begin
      tx_msg_q[0] <= SlotBits'(tx_hdr);
      for (int slot = 0; slot < int'(DataSlots); slot++) begin
        tx_msg_q[1+slot] <= str_tx_req.tdata[SlotBits*slot+:SlotBits];
      end
    end
  end

  assign tx_msg_valid = tx_valid_q;
  assign tx_msg = tx_msg_q;

  // RECEIVE
  str_req_t rx_beat;
  str_req_t rx_out;
  logic rx_in_ready;
  logic rx_out_valid;
  agd_str_hdr_t rx_hdr;

  assign rx_hdr = agd_str_hdr_t'(rx_msg[0]);

  logic unused_rx_hdr;
  assign unused_rx_hdr = ^rx_hdr.reserved;

  always_comb begin
    rx_beat = '0;
    rx_beat.tkeep = rx_hdr.keep;
    rx_beat.tuser = rx_hdr.user;
    rx_beat.tlast = rx_hdr.last;
    for (int slot = 0; slot < int'(DataSlots); slot++) begin
      rx_beat.tdata[SlotBits*slot+:SlotBits] = rx_msg[1+slot];
    end
  end

  agd_skid #(
      .Width(RxBits)
  ) u_rx_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (rx_msg_valid && active_q),
      .in_ready (rx_in_ready),
      .in_data  (rx_beat),
      .out_valid(rx_out_valid),
      .out_ready(str_rx_rsp.tready),
      .out_data (rx_out)
  );

  assign rx_msg_ready = rx_in_ready && active_q;

  always_comb begin
    str_rx_req = rx_out;
    str_rx_req.tvalid = rx_out_valid;
  end

  // QUIESCE
  logic quiesced_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_q  <= 1'b0;
      quiesced_q <= 1'b0;
    end else begin
      quiesce_q  <= quiesce_req;
      // Only the transmit path counts. What the port holds for the local sink has already
      // returned its credit, and a held sink must not block the drain of the far end.
      quiesced_q <= quiesce_q && stack_quiesce_ack && !owed_q && !tx_valid_q && !tx_take;
    end
  end

  assign stack_quiesce_req = quiesce_q;
  assign quiesced = quiesced_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_tx_msg_stable :
  assert property (tx_msg_valid && !tx_msg_ready |=> tx_msg_valid && $stable(tx_msg));

  a_tx_ready_rule :
  assert property (str_tx_rsp.tready |-> enable && tx_msg_ready);

  a_tx_no_overwrite :
  assert property (tx_take |-> !tx_valid_q || tx_msg_ready);

  a_rx_beat_stable :
  assert property (str_rx_req.tvalid && !str_rx_rsp.tready |=> str_rx_req.tvalid && $stable(
      str_rx_req
  ));

  a_quiesced_empty :
  assert property (quiesced |-> !tx_msg_valid);
`endif

endmodule
