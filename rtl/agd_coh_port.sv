// Coherence port: request, snoop, response and data channels on VCs 3 to 6.
module agd_coh_port
  import agd_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The coherence message layout is the same at every link width.
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    // verilator lint_on UNUSEDPARAM
    parameter type coh_req_t = agd_coh_req_t,
    parameter type coh_rsp_t = agd_coh_rsp_t,
    localparam int unsigned CohChannels = 4
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Local coherence stack
    input  coh_req_t coh_tx_req,
    output coh_rsp_t coh_tx_rsp,
    output coh_req_t coh_rx_req,
    input  coh_rsp_t coh_rx_rsp,

    // Packer and receive buffers; index 0 is VC 3
    output logic     [CohChannels-1:0] tx_msg_valid,
    input  logic     [CohChannels-1:0] tx_msg_ready,
    output agd_msg_t [CohChannels-1:0] tx_msg,
    input  logic     [CohChannels-1:0] rx_msg_valid,
    output logic     [CohChannels-1:0] rx_msg_ready,
    input  agd_msg_t [CohChannels-1:0] rx_msg,

    // Quiesce
    input  logic quiesce_req,
    output logic stack_quiesce_req,
    input  logic stack_quiesce_ack,
    output logic quiesced
);

  localparam int unsigned DataSlots = AxiDataBits / SlotBits;

  typedef enum int unsigned {
    ChanReq  = 0,
    ChanSnp  = 1,
    ChanRsp  = 2,
    ChanData = 3
  } chan_e;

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
  logic [CohChannels-1:0] tx_in_valid;
  agd_msg_t [CohChannels-1:0] tx_in_msg;
  logic [CohChannels-1:0] tx_ready;
  logic [CohChannels-1:0] tx_take;
  logic [CohChannels-1:0] tx_valid_q;
  agd_msg_t [CohChannels-1:0] tx_msg_q;

  always_comb begin
    tx_in_valid[ChanReq] = coh_tx_req.req_valid;
    tx_in_valid[ChanSnp] = coh_tx_req.snp_valid;
    tx_in_valid[ChanRsp] = coh_tx_req.rsp_valid;
    tx_in_valid[ChanData] = coh_tx_req.data_valid;
    tx_in_msg = '0;
    tx_in_msg[ChanReq][0] = SlotBits'(coh_tx_req.req);
    tx_in_msg[ChanSnp][0] = SlotBits'(coh_tx_req.snp);
    tx_in_msg[ChanRsp][0] = SlotBits'(coh_tx_req.rsp);
    tx_in_msg[ChanData][0] = SlotBits'(coh_tx_req.data_hdr);
    for (int slot = 0; slot < int'(DataSlots); slot++) begin
      tx_in_msg[ChanData][1+slot] = coh_tx_req.data[SlotBits*slot+:SlotBits];
    end
  end

  // A message waiting when the stack sees quiesce_req is still taken, and nothing after it.
  logic quiesce_q;
  logic [CohChannels-1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '1;
    end else if (!quiesce_q) begin
      owed_q <= '1;
    end else begin
      owed_q <= owed_q & tx_in_valid & ~tx_take;
    end
  end

  assign tx_ready = (active_q && enable) ? tx_msg_ready & (quiesce_q ? owed_q : '1) : '0;
  assign tx_take  = tx_in_valid & tx_ready;

  always_comb begin
    coh_tx_rsp = '0;
    coh_tx_rsp.req_ready = tx_ready[ChanReq];
    coh_tx_rsp.snp_ready = tx_ready[ChanSnp];
    coh_tx_rsp.rsp_ready = tx_ready[ChanRsp];
    coh_tx_rsp.data_ready = tx_ready[ChanData];
  end

  // As in the stream port, a held message always leaves in the cycle a new one is taken.
  for (genvar chan = 0; chan < CohChannels; chan++) begin : g_tx
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tx_valid_q[chan] <= 1'b0;
      end else if (tx_take[chan]) begin
        tx_valid_q[chan] <= 1'b1;
      end else if (tx_msg_ready[chan]) begin
        tx_valid_q[chan] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (tx_take[chan]) begin
        tx_msg_q[chan] <= tx_in_msg[chan];
      end
    end
  end

  assign tx_msg_valid = tx_valid_q;
  assign tx_msg = tx_msg_q;

  // RECEIVE
  logic [CohChannels-1:0] rx_in_ready;
  logic [CohChannels-1:0] rx_out_valid;
  logic [CohChannels-1:0] rx_out_ready;
  logic [CohChannels-1:0][SlotBits-1:0] rx_out_hdr;
  logic [AxiDataBits-1:0] rx_out_data;

  assign rx_out_ready[ChanReq]  = coh_rx_rsp.req_ready;
  assign rx_out_ready[ChanSnp]  = coh_rx_rsp.snp_ready;
  assign rx_out_ready[ChanRsp]  = coh_rx_rsp.rsp_ready;
  assign rx_out_ready[ChanData] = coh_rx_rsp.data_ready;

  for (genvar chan = 0; chan < CohChannels; chan++) begin : g_rx
    if (chan == ChanData) begin : g_data
      logic [AxiDataBits-1:0] rx_data;
      always_comb begin
        for (int slot = 0; slot < int'(DataSlots); slot++) begin
          rx_data[SlotBits*slot+:SlotBits] = rx_msg[chan][1+slot];
        end
      end

      agd_skid #(
          .Width(SlotBits + AxiDataBits)
      ) u_rx_skid (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (1'b0),
          .in_valid (rx_msg_valid[chan] && active_q),
          .in_ready (rx_in_ready[chan]),
          .in_data  ({rx_msg[chan][0], rx_data}),
          .out_valid(rx_out_valid[chan]),
          .out_ready(rx_out_ready[chan]),
          .out_data ({rx_out_hdr[chan], rx_out_data})
      );
    end else begin : g_header
      // Header-only messages use slot 0
      logic [MaxMsgSlots-1:1][SlotBits-1:0] unused_slots;
      assign unused_slots = rx_msg[chan][MaxMsgSlots-1:1];

      agd_skid #(
          .Width(SlotBits)
      ) u_rx_skid (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (1'b0),
          .in_valid (rx_msg_valid[chan] && active_q),
          .in_ready (rx_in_ready[chan]),
          .in_data  (rx_msg[chan][0]),
          .out_valid(rx_out_valid[chan]),
          .out_ready(rx_out_ready[chan]),
          .out_data (rx_out_hdr[chan])
      );
    end
  end

  assign rx_msg_ready = active_q ? rx_in_ready : '0;

  always_comb begin
    coh_rx_req = '0;
    coh_rx_req.req = CohHdrBits'(rx_out_hdr[ChanReq]);
    coh_rx_req.req_valid = rx_out_valid[ChanReq];
    coh_rx_req.snp = CohHdrBits'(rx_out_hdr[ChanSnp]);
    coh_rx_req.snp_valid = rx_out_valid[ChanSnp];
    coh_rx_req.rsp = CohHdrBits'(rx_out_hdr[ChanRsp]);
    coh_rx_req.rsp_valid = rx_out_valid[ChanRsp];
    coh_rx_req.data_hdr = CohHdrBits'(rx_out_hdr[ChanData]);
    coh_rx_req.data = rx_out_data;
    coh_rx_req.data_valid = rx_out_valid[ChanData];
  end

  // QUIESCE
  logic quiesced_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_q  <= 1'b0;
      quiesced_q <= 1'b0;
    end else begin
      quiesce_q <= quiesce_req;
      // Only the transmit path counts. What the port holds for the local sink has already
      // returned its credit, and a held sink must not block the drain of the far end.
      quiesced_q <= quiesce_q && stack_quiesce_ack && owed_q == '0 && tx_valid_q == '0 &&
          tx_take == '0;
    end
  end

  assign stack_quiesce_req = quiesce_q;
  assign quiesced = quiesced_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar chan = 0; chan < CohChannels; chan++) begin : g_assert
    a_tx_msg_stable :
    assert property (tx_msg_valid[chan] && !tx_msg_ready[chan] |=> tx_msg_valid[chan] && $stable(
        tx_msg[chan]
    ));

    a_tx_ready_rule :
    assert property (tx_ready[chan] |-> enable && tx_msg_ready[chan]);

    a_tx_no_overwrite :
    assert property (tx_take[chan] |-> !tx_valid_q[chan] || tx_msg_ready[chan]);

    a_rx_stable :
    assert property (rx_out_valid[chan] && !rx_out_ready[chan] |=> rx_out_valid[chan] && $stable(
        rx_out_hdr[chan]
    ));
  end

  a_quiesced_empty :
  assert property (quiesced |-> tx_msg_valid == '0);
`endif

endmodule
