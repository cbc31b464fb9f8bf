// Reset from unknown state: the small netlist must leave reset with known control outputs.
`timescale 1ns / 1ps
module agd_gate_xtb;

  localparam int unsigned HandshakeBits = 20;
  localparam int unsigned ControlBits = 64;
  localparam realtime HalfPeriod = 1.25ns;
  localparam int unsigned IdleCycles = 4;  // clock running before reset, every flop unknown
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 400;
  localparam int unsigned MaxReports = 10;

  logic clk;
  logic rst_n;
  logic [HandshakeBits-1:0] handshake;
  logic [ControlBits-1:0] control;
  int unsigned errors;
  int unsigned checked;

  agd_gate_xwrap u_wrap (
      .clk      (clk),
      .rst_n    (rst_n),
      .handshake(handshake),
      .control  (control)
  );

  initial begin
    clk = 1'b0;
    forever begin
      #(HalfPeriod) clk = ~clk;
    end
  end

  // CHECKS
  // Outputs are sampled just before each rising edge, where every flop has settled.
  task automatic check_known(input string phase);
    if ((^handshake) === 1'bx || (^control) === 1'bx) begin
      errors++;
      if (errors <= MaxReports) begin
        $display("ERROR %0t %s: unknown control output, handshake %b control %b", $time, phase,
                 handshake, control);
      end
    end
    checked++;
  endtask

  task automatic check_low_in_reset();
    if (handshake !== '0) begin
      errors++;
      if (errors <= MaxReports) begin
        $display("ERROR %0t in reset: valid or ready not low, handshake %b", $time, handshake);
      end
    end
  endtask

  // SEQUENCE
  initial begin
    errors  = 0;
    checked = 0;
    rst_n   = 1'b1;
    repeat (IdleCycles) @(posedge clk);

    #(HalfPeriod / 2) rst_n = 1'b0;
    repeat (ResetCycles) begin
      @(negedge clk);
      check_low_in_reset();
    end

    @(negedge clk);
    rst_n = 1'b1;
    repeat (CheckCycles) begin
      @(negedge clk);
      check_known("after reset");
    end

    if (checked != CheckCycles) begin
      errors++;
      $display("ERROR checked %0d cycles, expected %0d", checked, CheckCycles);
    end
    if (errors == 0) begin
      $display("TEST PASSED reset_from_x: control outputs known for %0d cycles after reset",
               checked);
    end else begin
      $display("TEST FAILED reset_from_x: %0d errors", errors);
    end
    $finish;
  end

endmodule
