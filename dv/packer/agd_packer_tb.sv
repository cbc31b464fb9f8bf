// Packer and port testbench top: each bench runs only the tests named for it.
module agd_packer_tb;
  import agd_pkg::*;

  agd_packer_bench #(
      .Cfg   (AgdDefaultCfg),
      .Suffix("")
  ) u_default ();

  agd_packer_bench #(
      .Cfg   (AgdSmallCfg),
      .Suffix("_small")
  ) u_small ();

  agd_port_bench u_ports ();

endmodule
