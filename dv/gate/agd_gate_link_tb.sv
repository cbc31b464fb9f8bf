// Two small adapter netlists back to back: bring-up, then stream and coherence traffic both ways.
`timescale 1ns / 1ps
module agd_gate_link_tb;

  localparam int unsigned Ends = 2;
  localparam int unsigned PhysLanes = 9;  // AgdSmallCfg, checked against the netlist
  localparam int unsigned WordBits = 32;
  localparam int unsigned LaneBits = PhysLanes * WordBits;
  localparam int unsigned DataBits = 512;
  localparam int unsigned KeepBits = DataBits / 8;
  localparam int unsigned UserBits = 32;
  localparam int unsigned HdrBits = 128;
  localparam int unsigned CohVcs = 4;
  localparam int unsigned DataVc = 3;
  localparam int unsigned Ports = CohVcs + 1;  // coherence VCs, then the stream
  localparam int unsigned StreamPort = CohVcs;
  localparam int unsigned Messages = 40;  // per port and direction
  localparam int unsigned ChannelDelay = 6;  // cycles, lanes and sideband alike
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned TimeoutCycles = 40000;
  localparam int unsigned DrainCycles = 400;
  localparam int unsigned MaxReports = 20;
  localparam realtime HalfPeriod = 1.25ns;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned sent[Ends][Ports];
  int unsigned received[Ends][Ports];  // by the receiving end
  int unsigned link_up_cycle[Ends];

  // PAYLOADS
  // Every field of a message is a hash of its source end, port and index, so the receiving
  // end can check each message and its order without a queue.
  function automatic logic [31:0] agd_mix(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic [31:0] agd_word(input int unsigned source, input int unsigned port,
                                     input int unsigned index, input int unsigned word);
    return agd_mix({source[1:0], port[2:0], word[6:0], index[19:0]});
  endfunction

  function automatic [DataBits-1:0] agd_data(input int unsigned source, input int unsigned port,
                                             input int unsigned index);
    logic [DataBits-1:0] data;
    for (int w = 0; w < DataBits / WordBits; w++) begin
      data[w*WordBits+:WordBits] = agd_word(source, port, index, w);
    end
    return data;
  endfunction

  function automatic [HdrBits-1:0] agd_header(input int unsigned source, input int unsigned port,
                                              input int unsigned index);
    logic [HdrBits-1:0] header;
    for (int w = 0; w < HdrBits / WordBits; w++) begin
      header[w*WordBits+:WordBits] = agd_word(source, port, index, 100 + w);
    end
    return header;
  endfunction

  function automatic [KeepBits+UserBits:0] agd_stream_side(input int unsigned source,
                                                           input int unsigned index);
    return {
      agd_word(source, StreamPort, index, 120),
      agd_word(source, StreamPort, index, 121),
      agd_word(source, StreamPort, index, 122),
      agd_word(source, StreamPort, index, 123)
    };
  endfunction

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever begin
      #(HalfPeriod) clk = ~clk;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic agd_error(input string text);
    errors++;
    if (errors <= MaxReports) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endtask

  for (genvar e = 0; e < Ends; e++) begin : g_end
    logic [7:0] phys_lanes;
    logic [DataBits-1:0] str_tx_tdata;
    logic [KeepBits-1:0] str_tx_tkeep;
    logic str_tx_tlast;
    logic [UserBits-1:0] str_tx_tuser;
    logic str_tx_tvalid;
    logic str_tx_tready;
    logic [DataBits-1:0] str_rx_tdata;
    logic [KeepBits-1:0] str_rx_tkeep;
    logic str_rx_tlast;
    logic [UserBits-1:0] str_rx_tuser;
    logic str_rx_tvalid;
    logic str_rx_tready;
    logic [CohVcs*HdrBits-1:0] coh_tx_hdr;
    logic [DataBits-1:0] coh_tx_data;
    logic [CohVcs-1:0] coh_tx_valid;
    logic [CohVcs-1:0] coh_tx_ready;
    logic [CohVcs*HdrBits-1:0] coh_rx_hdr;
    logic [DataBits-1:0] coh_rx_data;
    logic [CohVcs-1:0] coh_rx_valid;
    logic [CohVcs-1:0] coh_rx_ready;
    logic [2:0] quiesce_req;
    logic [2:0] quiesce_ack;
    logic [LaneBits-1:0] phy_tx_data;
    logic [PhysLanes-1:0] phy_tx_valid;
    logic [PhysLanes-1:0] phy_tx_lane_en;
    logic phy_loopback;
    logic [LaneBits-1:0] phy_rx_data;
    logic [PhysLanes-1:0] phy_rx_valid;
    logic sb_tx;
    logic sb_rx;

    agd_gate_end u_end (
        .clk           (clk),
        .rst_n         (rst_n),
        .die_id        (4'(e + 1)),
        .phys_lanes    (phys_lanes),
        .str_tx_tdata  (str_tx_tdata),
        .str_tx_tkeep  (str_tx_tkeep),
        .str_tx_tlast  (str_tx_tlast),
        .str_tx_tuser  (str_tx_tuser),
        .str_tx_tvalid (str_tx_tvalid),
        .str_tx_tready (str_tx_tready),
        .str_rx_tdata  (str_rx_tdata),
        .str_rx_tkeep  (str_rx_tkeep),
        .str_rx_tlast  (str_rx_tlast),
        .str_rx_tuser  (str_rx_tuser),
        .str_rx_tvalid (str_rx_tvalid),
        .str_rx_tready (str_rx_tready),
        .coh_tx_hdr    (coh_tx_hdr),
        .coh_tx_data   (coh_tx_data),
        .coh_tx_valid  (coh_tx_valid),
        .coh_tx_ready  (coh_tx_ready),
        .coh_rx_hdr    (coh_rx_hdr),
        .coh_rx_data   (coh_rx_data),
        .coh_rx_valid  (coh_rx_valid),
        .coh_rx_ready  (coh_rx_ready),
        .quiesce_req   (quiesce_req),
        .quiesce_ack   (quiesce_ack),
        .phy_tx_data   (phy_tx_data),
        .phy_tx_valid  (phy_tx_valid),
        .phy_tx_lane_en(phy_tx_lane_en),
        .phy_loopback  (phy_loopback),
        .phy_rx_data   (phy_rx_data),
        .phy_rx_valid  (phy_rx_valid),
        .sb_tx         (sb_tx),
        .sb_rx         (sb_rx)
    );

    // SAMPLED OUTPUTS
    // The netlist has no delays, so its outputs are read at the falling edge, where they have
    // settled, and the testbench drives its inputs after each rising edge.
    logic [LaneBits-1:0] seen_tx_data;
    logic [PhysLanes-1:0] seen_tx_valid;
    logic seen_sb_tx;
    logic [2:0] seen_quiesce_req;
    logic [Ports-1:0] seen_tx_ready;
    logic [Ports-1:0] seen_rx_valid;
    logic [DataBits-1:0] seen_str_tdata;
    logic [KeepBits+UserBits:0] seen_str_side;
    logic [CohVcs*HdrBits-1:0] seen_coh_hdr;
    logic [DataBits-1:0] seen_coh_data;

    always @(negedge clk) begin
      seen_tx_data <= phy_tx_data;
      seen_tx_valid <= phy_tx_valid & phy_tx_lane_en;
      seen_sb_tx <= sb_tx;
      seen_quiesce_req <= quiesce_req;
      seen_tx_ready <= {str_tx_tready, coh_tx_ready};
      seen_rx_valid <= {str_rx_tvalid, coh_rx_valid};
      seen_str_tdata <= str_rx_tdata;
      seen_str_side <= {str_rx_tkeep, str_rx_tuser, str_rx_tlast};
      seen_coh_hdr <= coh_rx_hdr;
      seen_coh_data <= coh_rx_data;
    end

    // Control outputs must be known once reset has ended.
    always @(negedge clk) begin
      if (rst_n && cycle > ResetCycles + 2) begin
        if ((^{str_tx_tready, coh_tx_ready, str_rx_tvalid, coh_rx_valid, phy_tx_valid,
               phy_tx_lane_en, phy_loopback, sb_tx, quiesce_req}) === 1'bx) begin
          agd_error($sformatf("end %0d: unknown control output", e));
        end
        if (phy_loopback === 1'b1) begin
          agd_error($sformatf("end %0d asks the PHY for loopback", e));
        end
      end
    end

    // QUIESCE
    always @(posedge clk) begin
      quiesce_ack <= seen_quiesce_req;
    end

    // LINK UP
    always @(posedge clk) begin
      if (!rst_n) begin
        link_up_cycle[e] <= 0;
      end else if (link_up_cycle[e] == 0 && seen_tx_ready[StreamPort]) begin
        link_up_cycle[e] <= cycle;
      end
    end

    // SOURCES
    // A port offers its next message three cycles in four, and holds it until it is taken.
    for (genvar p = 0; p < Ports; p++) begin : g_source
      logic valid;
      logic taken;
      int unsigned index;
      int unsigned next_index;
      int unsigned seed;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid <= 1'b0;
          index <= 0;
          seed  <= 1 + 16 * e + p;
        end else begin
          taken = valid && seen_tx_ready[p];
          next_index = index + (taken ? 1 : 0);
          seed  <= agd_mix(seed);
          index <= next_index;
          if (taken) begin
            sent[e][p] <= next_index;
          end
          if (!valid || taken) begin
            valid <= next_index < Messages && seed[1:0] != 2'b00;
          end
        end
      end
    end

    for (genvar v = 0; v < CohVcs; v++) begin : g_coh_drive
      assign coh_tx_valid[v] = g_source[v].valid;
      assign coh_tx_hdr[v*HdrBits+:HdrBits] = agd_header(e, v, g_source[v].index);
    end

    assign coh_tx_data = agd_data(e, DataVc, g_source[DataVc].index);
    assign str_tx_tvalid = g_source[StreamPort].valid;
    assign str_tx_tdata = agd_data(e, StreamPort, g_source[StreamPort].index);
    assign {str_tx_tkeep, str_tx_tuser, str_tx_tlast} = agd_stream_side(
        e, g_source[StreamPort].index
    );

    // SINKS
    // Messages arrive from the other end, exactly once and in order within each port.
    for (genvar p = 0; p < Ports; p++) begin : g_sink
      logic ready;
      int unsigned seed;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ready <= 1'b0;
          seed <= 101 + 16 * e + p;
          received[e][p] <= 0;
        end else begin
          seed  <= agd_mix(seed);
          ready <= seed[2:0] != 3'b000;
          if (ready && seen_rx_valid[p]) begin
            received[e][p] <= received[e][p] + 1;
            if (received[e][p] >= Messages) begin
              agd_error($sformatf("end %0d port %0d: message beyond the %0d sent", e, p, Messages));
            end else if (p == StreamPort) begin
              if (seen_str_tdata !== agd_data(
                      1 - e, p, received[e][p]
                  ) || seen_str_side !== agd_stream_side(
                      1 - e, received[e][p]
                  )) begin
                agd_error($sformatf(
                          "end %0d stream beat %0d differs from the one sent", e, received[e][p]));
              end
            end else begin
              if (seen_coh_hdr[p*HdrBits+:HdrBits] !== agd_header(
                      1 - e, p, received[e][p]
                  ) || (p == DataVc && seen_coh_data !== agd_data(
                      1 - e, p, received[e][p]
                  ))) begin
                agd_error(
                    $sformatf(
                    "end %0d VC %0d message %0d differs from the one sent", e, p, received[e][p]));
              end
            end
          end
        end
      end
    end

    assign coh_rx_ready  = {g_sink[3].ready, g_sink[2].ready, g_sink[1].ready, g_sink[0].ready};
    assign str_rx_tready = g_sink[StreamPort].ready;
  end

  // PHY
  // Each direction is a fixed delay line for the lane words and the sideband wire, and a lane
  // word is valid at the far end only if it was valid and enabled.
  for (genvar e = 0; e < Ends; e++) begin : g_channel
    logic [LaneBits-1:0] data_pipe[ChannelDelay];
    logic [PhysLanes-1:0] valid_pipe[ChannelDelay];
    logic [ChannelDelay-1:0] sb_pipe;

    always @(posedge clk) begin
      data_pipe[0] <= g_end[e].seen_tx_data;
      valid_pipe[0] <= rst_n ? g_end[e].seen_tx_valid : '0;
      sb_pipe[0] <= rst_n ? g_end[e].seen_sb_tx : 1'b1;
      for (int stage = 1; stage < ChannelDelay; stage++) begin
        data_pipe[stage] <= data_pipe[stage-1];
        valid_pipe[stage] <= valid_pipe[stage-1];
        sb_pipe[stage] <= sb_pipe[stage-1];
      end
    end

    assign g_end[1-e].phy_rx_data = data_pipe[ChannelDelay-1];
    assign g_end[1-e].phy_rx_valid = valid_pipe[ChannelDelay-1];
    assign g_end[1-e].sb_rx = sb_pipe[ChannelDelay-1];
  end

  // SEQUENCE
  // The result is kept in a flag because a return from inside the loops crashed Icarus 13.
  function automatic bit agd_all_received(input int unsigned count);
    bit done;
    done = 1'b1;
    for (int e = 0; e < Ends; e++) begin
      for (int p = 0; p < Ports; p++) begin
        if (received[e][p] < count) begin
          done = 1'b0;
        end
      end
    end
    return done;
  endfunction

  initial begin
    errors = 0;
    cycle  = 0;
    for (int e = 0; e < Ends; e++) begin
      for (int p = 0; p < Ports; p++) begin
        sent[e][p] = 0;
      end
    end
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;

    @(negedge clk);
    if (g_end[0].phys_lanes != PhysLanes || g_end[1].phys_lanes != PhysLanes) begin
      agd_error("the netlist is not built at the lane count of this testbench");
    end

    while (!agd_all_received(
        Messages
    ) && cycle < TimeoutCycles) begin
      @(posedge clk);
    end
    repeat (DrainCycles) @(posedge clk);

    $display("link up at cycle %0d (end 0) and %0d (end 1)", link_up_cycle[0], link_up_cycle[1]);
    for (int e = 0; e < Ends; e++) begin
      for (int p = 0; p < Ports; p++) begin
        $display("end %0d port %0d: %0d sent, %0d received from the other end", e, p, sent[e][p],
                 received[e][p]);
        if (sent[1-e][p] != Messages || received[e][p] != Messages) begin
          agd_error($sformatf("end %0d port %0d received %0d of %0d", e, p, received[e][p], Messages
                    ));
        end
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED link: %0d messages each way on every port, %0d cycles", Messages,
               cycle);
    end else begin
      $display("TEST FAILED link: %0d errors, %0d cycles", errors, cycle);
    end
    $finish;
  end

endmodule
