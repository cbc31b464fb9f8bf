// RAM bank stand-in with a free read port. The miter assumes both copies read the same data,
// which holds because every bank pin is a register that the proof compares.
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
endmodule

module agd_m74_miter
  import agd_pkg::*;
#(
    localparam int unsigned BeatBits = agd_beat_bits(AgdDefaultCfg),
    localparam int unsigned TagBits = $clog2(AgdDefaultCfg.ReplayDepth) +
        $clog2(agd_flit_beats(AgdDefaultCfg))
) (
    input logic                clk,
    input logic                rst_n,
    input logic                write_valid,
    input logic [ TagBits-1:0] write_tag,
    input logic [BeatBits-1:0] write_data,
    input logic                read_valid,
    input logic [ TagBits-1:0] read_tag,
    input logic                read_held,
    input logic                plan_flit_valid,
    input logic [ TagBits-1:0] plan_flit_tag,
    input logic                plan_replay_valid,
    input logic [ TagBits-1:0] plan_replay_tag,
    input logic                plan_oldest_valid,
    input logic [ TagBits-1:0] plan_oldest_tag,
    input logic                plan_boundary,
    input logic                plan_oldest_first
);
  logic [BeatBits-1:0] data_gold, data_gate;
  logic [2:0] late_gold, late_gate;

  agd_replay_buf_gold u_gold (
      .clk, .rst_n, .write_valid, .write_tag, .write_data, .read_valid, .read_tag, .read_held,
      .plan_flit_valid, .plan_flit_tag, .plan_replay_valid, .plan_replay_tag, .plan_oldest_valid,
      .plan_oldest_tag, .plan_boundary, .plan_oldest_first,
      .read_data(data_gold), .late_flit(late_gold[0]), .late_replay(late_gold[1]),
      .late_oldest(late_gold[2])
  );

  agd_replay_buf_gate u_gate (
      .clk, .rst_n, .write_valid, .write_tag, .write_data, .read_valid, .read_tag, .read_held,
      .plan_flit_valid, .plan_flit_tag, .plan_replay_valid, .plan_replay_tag, .plan_oldest_valid,
      .plan_oldest_tag, .plan_boundary, .plan_oldest_first,
      .read_data(data_gate), .late_flit(late_gate[0]), .late_replay(late_gate[1]),
      .late_oldest(late_gate[2])
  );

  // BANK OUTPUTS
  always_comb begin
    assume (u_gold.bank_rdata == u_gate.bank_rdata);
  end

  // OUTPUTS AND STATE
  // from_bank_sel_q is compared only while from_bank_q is high, the one time it is read.
  always_comb begin
    assert (data_gold == data_gate);
    assert (late_gold == late_gate);
    assert (u_gold.bank_en_q == u_gate.bank_en_q);
    assert (u_gold.bank_we_q == u_gate.bank_we_q);
    assert (u_gold.bank_addr_q == u_gate.bank_addr_q);
    assert (u_gold.bank_tag_q == u_gate.bank_tag_q);
    assert (u_gold.landed_q == u_gate.landed_q);
    assert (u_gold.landed_tag_q == u_gate.landed_tag_q);
    assert (u_gold.queue_valid_q == u_gate.queue_valid_q);
    assert (u_gold.queue_tag_q == u_gate.queue_tag_q);
    assert (u_gold.queue_data_q == u_gate.queue_data_q);
    assert (u_gold.cache_valid_q == u_gate.cache_valid_q);
    assert (u_gold.cache_tag_q == u_gate.cache_tag_q);
    assert (u_gold.cache_data_q == u_gate.cache_data_q);
    assert (u_gold.want_late_q == u_gate.want_late_q);
    assert (u_gold.from_bank_q == u_gate.from_bank_q);
    assert (!u_gold.from_bank_q || u_gold.from_bank_sel_q == u_gate.from_bank_sel_q);
    assert (u_gold.hold_q == u_gate.hold_q);
  end
endmodule
