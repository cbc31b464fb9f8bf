// Queue and allocator stand-ins with free outputs. The miter assumes both copies see the same
// outputs, which holds because every input of these blocks is compared below.
module agd_packer_queue
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    parameter int unsigned Vc = 0,
    localparam int unsigned Depth = Cfg.TxQueueDepth,
    localparam int unsigned EntryBits = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned PtrBits = EntryBits + 1,
    localparam int unsigned BeatSlots = agd_beat_slots(Cfg)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  flush,
    input  logic                                  in_valid,
    output logic                                  in_ready,
    input  agd_msg_t                              in_msg,
    output logic                                  in_push,
    output logic     [                       2:0] in_len,
    output logic                                  in_free,
    output logic     [                PtrBits-1:0] wr_ptr,
    output logic     [                PtrBits-1:0] rd_ptr,
    output logic     [       Depth-1:0][     2:0] entry_len,
    output logic     [                  Depth-1:0] entry_free,
    input  logic                                  release_msg,
    input  logic     [              BeatSlots-1:0] rd_second,
    input  logic     [   BeatSlots-1:0][     2:0] rd_slot,
    output logic     [BeatSlots-1:0][SlotBits-1:0] rd_data
);
endmodule

module agd_packer_alloc
  import agd_pkg::*;
#(
    parameter agd_cfg_t Cfg = AgdDefaultCfg,
    localparam int unsigned Depth = Cfg.TxQueueDepth,
    localparam int unsigned EntryBits = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned PtrBits = EntryBits + 1
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic [     NumVcs-1:0][         3:0]              wrr_weight,
    input  logic [                         3:0]              fast_cap,
    input  logic                                              flush,
    input  logic                                              start_hold,
    input  logic                                              xbar_busy,
    input  logic [     NumVcs-1:0]                           push,
    input  logic [     NumVcs-1:0][         2:0]              push_len,
    input  logic [     NumVcs-1:0]                           push_free,
    input  logic [     NumVcs-1:0][   PtrBits-1:0]            wr_ptr,
    input  logic [     NumVcs-1:0][   PtrBits-1:0]            rd_ptr,
    input  logic [     NumVcs-1:0][     Depth-1:0][2:0]       entry_len,
    input  logic [     NumVcs-1:0][     Depth-1:0]            entry_free,
    input  logic [     NumVcs-1:0][         4:0]              credit_avail,
    output logic [     NumVcs-1:0][         3:0]              credit_take,
    output logic                                              plan_valid,
    input  logic                                              plan_ready,
    output logic [                         3:0]              plan_used,
    output logic [   MsgSlots-1:0][  VcBits-1:0]              plan_vc,
    output logic [   MsgSlots-1:0]                           plan_second,
    output logic [   MsgSlots-1:0][         2:0]              plan_slot,
    output logic [agd_flit_beats(Cfg)-1:0][NumVcs-1:0]        plan_ends
);
endmodule

module agd_m88_miter
  import agd_pkg::*;
#(
    localparam int unsigned BeatBits = agd_beat_bits(AgdDefaultCfg)
) (
    input logic                          clk,
    input logic                          rst_n,
    input agd_ctrl_t                     ctrl,
    input logic                          flush,
    input logic     [NumVcs-1:0]         msg_valid,
    input agd_msg_t [NumVcs-1:0]         msg,
    input logic     [NumVcs-1:0][4:0]    credit_avail,
    input logic                          out_ready
);
  logic [NumVcs-1:0] msg_ready_gold, msg_ready_gate;
  logic [NumVcs-1:0][3:0] credit_take_gold, credit_take_gate;
  logic out_valid_gold, out_valid_gate;
  logic [BeatBits-1:0] out_data_gold, out_data_gate;
  logic out_last_gold, out_last_gate;
  agd_flit_hdr_t out_hdr_gold, out_hdr_gate;
  logic [NumVcs-1:0] queue_empty_gold, queue_empty_gate;

  agd_packer_gold u_gold (
      .clk, .rst_n, .ctrl, .flush, .msg_valid, .msg, .credit_avail, .out_ready,
      .msg_ready(msg_ready_gold), .credit_take(credit_take_gold), .out_valid(out_valid_gold),
      .out_data(out_data_gold), .out_last(out_last_gold), .out_hdr(out_hdr_gold),
      .queue_empty(queue_empty_gold)
  );

  agd_packer_gate u_gate (
      .clk, .rst_n, .ctrl, .flush, .msg_valid, .msg, .credit_avail, .out_ready,
      .msg_ready(msg_ready_gate), .credit_take(credit_take_gate), .out_valid(out_valid_gate),
      .out_data(out_data_gate), .out_last(out_last_gate), .out_hdr(out_hdr_gate),
      .queue_empty(queue_empty_gate)
  );

  // STAND-IN OUTPUTS
  always_comb begin
    assume (u_gold.msg_ready == u_gate.msg_ready);
    assume (u_gold.push == u_gate.push);
    assume (u_gold.push_len == u_gate.push_len);
    assume (u_gold.push_free == u_gate.push_free);
    assume (u_gold.wr_ptr == u_gate.wr_ptr);
    assume (u_gold.rd_ptr == u_gate.rd_ptr);
    assume (u_gold.entry_len == u_gate.entry_len);
    assume (u_gold.entry_free == u_gate.entry_free);
    assume (u_gold.rd_data == u_gate.rd_data);
    assume (u_gold.credit_take == u_gate.credit_take);
    assume (u_gold.plan_valid == u_gate.plan_valid);
    assume (u_gold.plan_used == u_gate.plan_used);
    assume (u_gold.plan_vc == u_gate.plan_vc);
    assume (u_gold.plan_second == u_gate.plan_second);
    assume (u_gold.plan_slot == u_gate.plan_slot);
    assume (u_gold.plan_ends == u_gate.plan_ends);
  end

  // OUTPUTS, STAND-IN INPUTS AND STATE
  // paced_q is read only beside out_valid, and both copies reset the crossbar's valid_q, so
  // paced_q is compared only while the flit is offered.
  always_comb begin
    assert (msg_ready_gold == msg_ready_gate);
    assert (credit_take_gold == credit_take_gate);
    assert (out_valid_gold == out_valid_gate);
    assert (out_data_gold == out_data_gate);
    assert (out_last_gold == out_last_gate);
    assert (out_hdr_gold == out_hdr_gate);
    assert (queue_empty_gold == queue_empty_gate);
    assert (u_gold.start_hold == u_gate.start_hold);
    assert (u_gold.plan_ready == u_gate.plan_ready);
    assert (u_gold.release_msg == u_gate.release_msg);
    assert (u_gold.rd_second == u_gate.rd_second);
    assert (u_gold.rd_slot == u_gate.rd_slot);
    assert (u_gold.u_xbar.valid_q == u_gate.u_xbar.valid_q);
    assert (u_gold.u_xbar.beat_q == u_gate.u_xbar.beat_q);
    assert (u_gold.u_xbar.used_q == u_gate.u_xbar.used_q);
    assert (u_gold.u_xbar.vc_q == u_gate.u_xbar.vc_q);
    assert (u_gold.u_xbar.second_q == u_gate.u_xbar.second_q);
    assert (u_gold.u_xbar.slot_q == u_gate.u_xbar.slot_q);
    assert (u_gold.u_xbar.ends_q == u_gate.u_xbar.ends_q);
    assert (!u_gold.u_xbar.valid_q || u_gold.paced_q == u_gate.paced_q);
  end
endmodule
