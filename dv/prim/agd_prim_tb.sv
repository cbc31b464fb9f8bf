// Self-checking testbench of the shared primitives.
module agd_prim_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned DataBits = 16;
  localparam int unsigned NumFifos = 4;
  localparam int unsigned FifoDepth[NumFifos] = '{2, 3, 4, 5};
  localparam int unsigned NumRams = 2;
  localparam int unsigned RamWidth[NumRams] = '{20, 8};
  localparam int unsigned RamDepth[NumRams] = '{24, 16};
  localparam int unsigned NumSyncs = 2;
  localparam int unsigned SyncStages[NumSyncs] = '{2, 3};
  localparam logic [3:0] SyncReset[NumSyncs] = '{4'hA, 4'h5};

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        arst_n = 1'b1;

  string       test_name;
  int unsigned seed;
  int unsigned errors = 0;
  int unsigned checks = 0;

  // TEST CONTROLS
  bit          fifo_on = 1'b0;
  bit          skid_on = 1'b0;
  bit          ram_1p_on = 1'b0;
  bit          ram_1r1w_on = 1'b0;
  bit          sync_on = 1'b0;
  bit          check_reset = 1'b0;
  int unsigned push_percent = 50;
  int unsigned pop_percent = 50;
  int unsigned collide_percent = 25;
  int unsigned flush_percent = 0;

  // COUNTERS
  int unsigned fifo_pushes          [NumFifos];
  int unsigned fifo_pops            [NumFifos];
  int unsigned fifo_full_cycles     [NumFifos];
  int unsigned fifo_empty_cycles    [NumFifos];
  int unsigned fifo_blocked         [NumFifos];
  int unsigned fifo_left            [NumFifos];
  int unsigned ram_1p_reads         [ NumRams];
  int unsigned ram_1p_writes        [ NumRams];
  int unsigned ram_1r1w_reads       [ NumRams];
  int unsigned ram_1r1w_collisions  [ NumRams];
  int unsigned skid_in = 0;
  int unsigned skid_out = 0;
  int unsigned skid_left = 0;
  int unsigned skid_idle_out = 0;
  int unsigned skid_flushes = 0;
  int unsigned skid_dropped = 0;
  int unsigned skid_kept = 0;

  always #5 clk = ~clk;

  // Both resets fall after time 0 so that the asynchronous reset branches see an edge.
  initial begin
    #1;
    rst_n  = 1'b0;
    arst_n = 1'b0;
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("%0t ERROR %s", $time, what);
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Test code acts 2 ns after a rising edge, away from the drivers at the falling edge.
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  // FIFOS
  for (genvar i = 0; i < NumFifos; i++) begin : g_fifo
    localparam int unsigned Depth = FifoDepth[i];
    localparam int unsigned CountBits = $clog2(Depth + 1);

    logic                 push_valid = 1'b0;
    logic                 push_ready;
    logic [ DataBits-1:0] push_data = '0;
    logic                 pop_valid;
    logic                 pop_ready = 1'b0;
    logic [ DataBits-1:0] pop_data;
    logic [CountBits-1:0] count;
    logic [ DataBits-1:0] model             [$];

    agd_fifo #(
        .Width(DataBits),
        .Depth(Depth)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data),
        .count     (count)
    );

    always @(negedge clk) begin
      if (!rst_n) begin
        model.delete();
        if (check_reset) begin
          check(!pop_valid && push_ready && count == '0, $sformatf(
                "fifo %0d not empty in reset", Depth));
        end
        push_valid = 1'b0;
        pop_ready  = 1'b0;
      end else if (fifo_on) begin
        check(int'(count) == model.size(), $sformatf(
              "fifo %0d count %0d, model %0d", Depth, count, model.size()));
        check(push_ready == (model.size() < Depth), $sformatf("fifo %0d push_ready", Depth));
        check(pop_valid == (model.size() > 0), $sformatf("fifo %0d pop_valid", Depth));
        if (pop_valid && model.size() > 0) begin
          check(pop_data == model[0], $sformatf(
                "fifo %0d pop_data %h, expected %h", Depth, pop_data, model[0]));
        end
        if (model.size() == Depth) fifo_full_cycles[i]++;
        if (model.size() == 0) fifo_empty_cycles[i]++;

        push_valid = chance(push_percent);
        push_data  = DataBits'($urandom);
        pop_ready  = chance(pop_percent);
        #1;
        check(push_ready == (model.size() < Depth), $sformatf(
              "fifo %0d push_ready moved with pop_ready", Depth));

        if (pop_valid && pop_ready) begin
          void'(model.pop_front());
          fifo_pops[i]++;
        end
        if (push_valid && push_ready) begin
          model.push_back(push_data);
          fifo_pushes[i]++;
        end else if (push_valid) begin
          fifo_blocked[i]++;
        end
        fifo_left[i] = model.size();
      end else begin
        push_valid = 1'b0;
        pop_ready  = 1'b0;
      end
    end
  end

  // SKID BUFFER
  logic                skid_flush = 1'b0;
  logic                skid_in_valid = 1'b0;
  logic                skid_in_ready;
  logic [DataBits-1:0] skid_in_data = '0;
  logic                skid_out_valid;
  logic                skid_out_ready = 1'b0;
  logic [DataBits-1:0] skid_out_data;
  logic [DataBits-1:0] skid_model            [$];

  agd_skid #(
      .Width(DataBits)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (skid_flush),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in_data),
      .out_valid(skid_out_valid),
      .out_ready(skid_out_ready),
      .out_data (skid_out_data)
  );

  always @(negedge clk) begin
    if (!rst_n) begin
      skid_model.delete();
      skid_flush     = 1'b0;
      skid_in_valid  = 1'b0;
      skid_out_ready = 1'b0;
    end else if (skid_on) begin
      check(skid_in_ready == (skid_model.size() < 2), "skid in_ready");
      check(skid_out_valid == (skid_model.size() > 0), "skid out_valid");
      if (skid_out_valid && skid_model.size() > 0) begin
        check(skid_out_data == skid_model[0], $sformatf(
              "skid out_data %h, expected %h", skid_out_data, skid_model[0]));
      end

      skid_in_valid  = chance(push_percent);
      skid_in_data   = DataBits'($urandom);
      skid_out_ready = chance(pop_percent);
      skid_flush     = chance(flush_percent);
      #1;
      check(skid_in_ready == (skid_model.size() < 2), "skid in_ready moved with out_ready");

      if (!skid_out_valid) skid_idle_out++;
      if (skid_out_valid && skid_out_ready) begin
        void'(skid_model.pop_front());
        skid_out++;
      end

      // A flush keeps only an output word the sink has not taken, and drops the input.
      if (skid_flush) begin
        skid_flushes++;
        if (skid_out_valid && !skid_out_ready) begin
          skid_kept++;
        end
        while (skid_model.size() > ((skid_out_valid && !skid_out_ready) ? 1 : 0)) begin
          void'(skid_model.pop_back());
          skid_dropped++;
        end
        if (skid_in_valid && skid_in_ready) begin
          skid_in++;
          skid_dropped++;
        end
      end else if (skid_in_valid && skid_in_ready) begin
        skid_model.push_back(skid_in_data);
        skid_in++;
      end
      skid_left = skid_model.size();
    end else begin
      skid_flush     = 1'b0;
      skid_in_valid  = 1'b0;
      skid_out_ready = 1'b0;
    end
  end

  // RAMS
  for (genvar i = 0; i < NumRams; i++) begin : g_ram
    localparam int unsigned Width = RamWidth[i];
    localparam int unsigned Depth = RamDepth[i];
    localparam int unsigned AddrBits = $clog2(Depth);

    logic                en = 1'b0;
    logic                we = 1'b0;
    logic [AddrBits-1:0] addr = '0;
    logic [   Width-1:0] wdata = '0;
    logic [   Width-1:0] rdata;
    logic [   Width-1:0] model_1p        [Depth];
    bit                  written_1p      [Depth];
    logic [   Width-1:0] expect_1p;
    bit                  known_1p = 1'b0;

    logic                read_en = 1'b0;
    logic [AddrBits-1:0] read_addr = '0;
    logic [   Width-1:0] read_data;
    logic                write_en = 1'b0;
    logic [AddrBits-1:0] write_addr = '0;
    logic [   Width-1:0] write_data = '0;
    logic [   Width-1:0] model_2p        [Depth];
    bit                  written_2p      [Depth];
    logic [   Width-1:0] expect_2p;
    bit                  known_2p = 1'b0;

    agd_ram_1p #(
        .Width(Width),
        .Depth(Depth)
    ) u_ram_1p (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    agd_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_ram_1r1w (
        .clk       (clk),
        .rst_n     (rst_n),
        .read_en   (read_en),
        .read_addr (read_addr),
        .read_data (read_data),
        .write_en  (write_en),
        .write_addr(write_addr),
        .write_data(write_data)
    );

    always @(negedge clk) begin
      if (rst_n) begin
        if (known_1p) begin
          check(rdata == expect_1p, $sformatf(
                "ram_1p %0dx%0d rdata %h, expected %h", Depth, Width, rdata, expect_1p));
        end
        if (known_2p) begin
          check(read_data == expect_2p, $sformatf(
                "ram_1r1w %0dx%0d read_data %h, expected %h", Depth, Width, read_data, expect_2p));
        end

        // one-port
        en = ram_1p_on && chance(70);
        we = chance(push_percent);
        addr = AddrBits'($urandom_range(Depth - 1));
        wdata = Width'($urandom);
        if (en && !we) begin
          known_1p  = written_1p[addr];
          expect_1p = model_1p[addr];
          ram_1p_reads[i]++;
        end
        if (en && we) begin
          model_1p[addr]   = wdata;
          written_1p[addr] = 1'b1;
          ram_1p_writes[i]++;
        end

        // read and write ports
        read_en = ram_1r1w_on && chance(60);
        write_en = ram_1r1w_on && chance(push_percent);
        read_addr = AddrBits'($urandom_range(Depth - 1));
        write_addr = chance(collide_percent) ? read_addr : AddrBits'($urandom_range(Depth - 1));
        write_data = Width'($urandom);
        if (read_en) begin
          known_2p  = written_2p[read_addr];
          expect_2p = model_2p[read_addr];
          ram_1r1w_reads[i]++;
          if (write_en && write_addr == read_addr) ram_1r1w_collisions[i]++;
        end
        if (write_en) begin
          model_2p[write_addr]   = write_data;
          written_2p[write_addr] = 1'b1;
        end
      end else begin
        en = 1'b0;
        read_en = 1'b0;
        write_en = 1'b0;
      end
    end
  end

  // SYNCHRONIZERS
  for (genvar i = 0; i < NumSyncs; i++) begin : g_sync
    localparam int unsigned Stages = SyncStages[i];
    localparam logic [3:0] ResetValue = SyncReset[i];

    logic [3:0] in_data = '0;
    logic [3:0] out_data;
    logic [3:0] history[$];

    agd_sync #(
        .Width(4),
        .Stages(Stages),
        .ResetValue(ResetValue)
    ) u_sync (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_data (in_data),
        .out_data(out_data)
    );

    always @(negedge clk) begin
      if (!rst_n) begin
        history.delete();
        repeat (Stages) history.push_back(ResetValue);
        if (sync_on && check_reset) begin
          check(out_data == ResetValue, $sformatf("sync %0d stages not at reset value", Stages));
        end
      end else if (sync_on) begin
        check(out_data == history[0], $sformatf(
              "sync %0d stages out %h, expected %h", Stages, out_data, history[0]));
      end
      void'(history.pop_front());
      in_data = 4'($urandom);
      history.push_back(in_data);
    end
  end

  logic rst_sync_2;
  logic rst_sync_3;

  agd_rst_sync #(
      .Stages(2)
  ) u_rst_sync_2 (
      .clk       (clk),
      .rst_n     (arst_n),
      .sync_rst_n(rst_sync_2)
  );

  agd_rst_sync #(
      .Stages(3)
  ) u_rst_sync_3 (
      .clk       (clk),
      .rst_n     (arst_n),
      .sync_rst_n(rst_sync_3)
  );

  // TESTS
  // Reset is held across at least one falling edge so that the models see it.
  task automatic reset_cycle(int unsigned cycles);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  task automatic fifo_phases(int unsigned cycles);
    int unsigned mix[8][2] = '{
        '{90, 30},
        '{30, 90},
        '{50, 50},
        '{100, 100},
        '{70, 70},
        '{100, 20},
        '{20, 100},
        '{0, 0}
    };
    foreach (mix[p]) begin
      push_percent = (p == 7) ? $urandom_range(100) : mix[p][0];
      pop_percent  = (p == 7) ? $urandom_range(100) : mix[p][1];
      wait_cycles(cycles);
    end
  endtask

  task automatic drain(int unsigned cycles);
    push_percent = 0;
    pop_percent  = 100;
    wait_cycles(cycles);
  endtask

  task automatic test_fifo_random();
    fifo_on = 1'b1;
    fifo_phases(400);
    drain(20);
    for (int i = 0; i < NumFifos; i++) begin
      check(fifo_pushes[i] > 1000 && fifo_pushes[i] == fifo_pops[i] && fifo_left[i] == 0, $sformatf(
            "fifo %0d traffic: %0d pushes, %0d pops", i, fifo_pushes[i], fifo_pops[i]));
      check(fifo_full_cycles[i] > 50 && fifo_empty_cycles[i] > 50 && fifo_blocked[i] > 50,
            $sformatf(
            "fifo %0d reached full %0d and empty %0d cycles",
            i,
            fifo_full_cycles[i],
            fifo_empty_cycles[i]
            ));
    end
  endtask

  task automatic test_fifo_reset();
    fifo_on = 1'b1;
    check_reset = 1'b1;
    repeat (4) begin
      push_percent = 80;
      pop_percent  = 40;
      wait_cycles($urandom_range(20, 200));
      reset_cycle($urandom_range(1, 4));
    end
    fifo_phases(100);
    drain(20);
    for (int i = 0; i < NumFifos; i++) begin
      check(fifo_pushes[i] > 300 && fifo_left[i] == 0 && fifo_full_cycles[i] > 0, $sformatf(
            "fifo %0d traffic around resets: %0d pushes", i, fifo_pushes[i]));
    end
  endtask

  task automatic test_skid_random();
    skid_on = 1'b1;
    fifo_phases(500);
    drain(10);
    check(skid_in > 1000 && skid_in == skid_out && skid_left == 0, $sformatf(
          "skid traffic: %0d in, %0d out", skid_in, skid_out));
  endtask

  task automatic test_skid_throughput();
    int unsigned start_out;
    int unsigned start_idle;
    skid_on = 1'b1;

    // both sides always ready: one transfer every cycle after the first
    push_percent = 100;
    pop_percent = 100;
    wait_cycles(5);
    start_out = skid_out;
    wait_cycles(1000);
    check(skid_out - start_out == 1000, $sformatf(
          "skid moved %0d words in 1000 cycles", skid_out - start_out));

    // source always valid: the output never runs dry under backpressure
    pop_percent = 50;
    start_idle  = skid_idle_out;
    wait_cycles(1000);
    check(skid_idle_out == start_idle, $sformatf(
          "skid output idle %0d cycles", skid_idle_out - start_idle));

    // sink always ready: nothing is held back
    push_percent = 50;
    pop_percent  = 100;
    wait_cycles(1000);
    check(skid_left <= 1, $sformatf("skid holds %0d words with the sink ready", skid_left));
    drain(10);
    check(skid_in == skid_out, "skid lost words");
  endtask

  task automatic test_skid_flush();
    skid_on = 1'b1;
    flush_percent = 5;
    fifo_phases(500);
    flush_percent = 0;
    drain(10);
    check(skid_in > 1000 && skid_in == skid_out + skid_dropped && skid_left == 0, $sformatf(
          "skid traffic: %0d in, %0d out, %0d dropped", skid_in, skid_out, skid_dropped));
    check(skid_flushes > 100 && skid_kept > 20 && skid_dropped > 20, $sformatf(
          "skid flushes: %0d, %0d holding, %0d dropped", skid_flushes, skid_kept, skid_dropped));
  endtask

  task automatic test_ram_random(bit one_port);
    ram_1p_on = one_port;
    ram_1r1w_on = !one_port;
    push_percent = 90;
    wait_cycles(100);
    push_percent = 50;
    wait_cycles(2000);
    collide_percent = 80;
    wait_cycles(500);
    push_percent = 10;
    wait_cycles(500);
    for (int i = 0; i < NumRams; i++) begin
      if (one_port) begin
        check(ram_1p_reads[i] > 500 && ram_1p_writes[i] > 500, $sformatf(
              "ram_1p %0d: %0d reads, %0d writes", i, ram_1p_reads[i], ram_1p_writes[i]));
      end else begin
        check(
            ram_1r1w_reads[i] > 500 && ram_1r1w_collisions[i] > 100, $sformatf(
            "ram_1r1w %0d: %0d reads, %0d collisions", i, ram_1r1w_reads[i], ram_1r1w_collisions[i]
            ));
      end
    end
  endtask

  task automatic test_sync_delay();
    sync_on = 1'b1;
    check_reset = 1'b1;
    wait_cycles(500);
    repeat (3) begin
      reset_cycle($urandom_range(1, 3));
      wait_cycles($urandom_range(20, 100));
    end
  endtask

  task automatic test_rst_sync();
    repeat (50) begin
      int unsigned offset;

      // assertion takes effect without a clock edge
      @(posedge clk);
      offset = $urandom_range(1, 9);
      #(offset * 1ns);
      arst_n = 1'b0;
      #0.1ns;
      check(!rst_sync_2 && !rst_sync_3, "reset output not asserted at once");
      repeat ($urandom_range(
          1, 4
      )) begin
        @(posedge clk);
        #0.1ns;
        check(!rst_sync_2 && !rst_sync_3, "reset output released while input low");
      end

      // release takes exactly Stages rising edges
      offset = $urandom_range(1, 9);
      #(offset * 1ns);
      arst_n = 1'b1;
      for (int edge_count = 1; edge_count <= 4; edge_count++) begin
        @(posedge clk);
        #0.1ns;
        check(rst_sync_2 == (edge_count >= 2), $sformatf(
              "two-stage reset after %0d edges is %b", edge_count, rst_sync_2));
        check(rst_sync_3 == (edge_count >= 3), $sformatf(
              "three-stage reset after %0d edges is %b", edge_count, rst_sync_3));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("test %s seed %0d", test_name, seed);

    // release between a falling and a rising edge, as in reset_cycle
    repeat (3) @(negedge clk);
    #2;
    rst_n = 1'b1;
    wait_cycles(2);

    case (test_name)
      "fifo_random": test_fifo_random();
      "fifo_reset": test_fifo_reset();
      "skid_random": test_skid_random();
      "skid_throughput": test_skid_throughput();
      "skid_flush": test_skid_flush();
      "ram_1p_random": test_ram_random(1'b1);
      "ram_1r1w_random": test_ram_random(1'b0);
      "sync_delay": test_sync_delay();
      "rst_sync": test_rst_sync();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (checks == 0) begin
      errors++;
      $display("ERROR no checks ran");
    end
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors in %0d checks)", errors, checks);
    $finish;
  end

endmodule
