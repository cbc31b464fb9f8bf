// Per-ID response order harness for agd_axi_sub_order.
module agd_axi_order_fv #(
    parameter int unsigned Tags = 4,
    parameter int unsigned Ids = 2,
    localparam int unsigned TagBits = $clog2(Tags),
    localparam int unsigned IdBits = $clog2(Ids),
    localparam int unsigned CountBits = $clog2(Tags + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               append,
    input logic [ IdBits-1:0] append_id,
    input logic [TagBits-1:0] append_tag,
    input logic               remove,
    input logic [ IdBits-1:0] remove_id
);

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [CountBits-1:0] count_t;

  tag_t           next_head;
  logic           next_valid;
  tag_t [Ids-1:0] head;
  logic [Ids-1:0] nonempty;
  logic           first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // DESIGN
  agd_axi_sub_order #(
      .Tags(Tags),
      .Ids (Ids)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .append    (append),
      .append_id (append_id),
      .append_tag(append_tag),
      .remove    (remove),
      .remove_id (remove_id),
      .next_head (next_head),
      .next_valid(next_valid),
      .head      (head),
      .nonempty  (nonempty)
  );

  // LIST MODEL
  // Each ID keeps its tags in request order. A tag is in use from its append until its
  // removal, and the bridge never appends a tag in use.
  tag_t   [ Ids-1:0][Tags-1:0] list_q;
  count_t [ Ids-1:0]           count_q;
  logic   [Tags-1:0]           in_use_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_q   <= '0;
      count_q  <= '0;
      in_use_q <= '0;
    end else begin
      for (int id = 0; id < Ids; id++) begin
        logic   drop;
        logic   add;
        count_t kept;
        drop = remove && remove_id == IdBits'(id);
        add  = append && append_id == IdBits'(id);
        kept = count_q[id] - count_t'(drop);
        for (int place = 0; place < Tags; place++) begin
          if (drop && place + 1 < Tags) list_q[id][place] <= list_q[id][place+1];
          if (add && count_t'(place) == kept) list_q[id][place] <= append_tag;
        end
        count_q[id] <= kept + count_t'(add);
      end
      in_use_q <= (in_use_q & ~(remove ? Tags'(1) << head[remove_id] : '0)) |
          (append ? Tags'(1) << append_tag : '0);
    end
  end

  int unsigned listed;

  always_comb begin
    listed = 0;
    for (int id = 0; id < Ids; id++) listed += 32'(count_q[id]);
  end

  // PROPERTIES
  always_comb begin
    if (first_q) assume (!rst_n);
    if (rst_n) begin
      assume (!remove || count_q[remove_id] != '0);
      assume (!append || !in_use_q[append_tag]);
    end

    if (rst_n) begin
      for (int id = 0; id < Ids; id++) begin
        // Responses of one ID leave in request order
        assert (nonempty[id] == (count_q[id] != '0));
        if (count_q[id] != '0) assert (head[id] == list_q[id][0]);
      end
      if (remove) begin
        assert (next_valid == (count_q[remove_id] > count_t'(1)));
        if (next_valid) assert (next_head == list_q[remove_id][1]);
      end
    end

    // Model against design state, so that induction closes at a small depth
    if (rst_n) begin
      assert (32'($countones(in_use_q)) == listed);
      for (int id = 0; id < Ids; id++) begin
        for (int place = 0; place < Tags; place++) begin
          if (count_t'(place) < count_q[id]) begin
            assert (in_use_q[list_q[id][place]]);
            for (int other = 0; other < Ids; other++) begin
              for (int later = 0; later < Tags; later++) begin
                if ((other > id || (other == id && later > place)) &&
                    count_t'(later) < count_q[other]) begin
                  assert (list_q[id][place] != list_q[other][later]);
                end
              end
            end
          end
        end
        if (count_q[id] != '0) assert (u_dut.tail_q[id] == list_q[id][count_q[id]-1]);
        for (int place = 0; place + 1 < Tags; place++) begin
          if (count_t'(place + 1) < count_q[id]) begin
            assert (u_dut.next_q[list_q[id][place]] == list_q[id][place+1]);
          end
        end
      end
    end

    cover (rst_n && count_q[0] == count_t'(2) && count_q[Ids-1] == count_t'(1) && remove &&
           append && remove_id == append_id);
  end

endmodule
