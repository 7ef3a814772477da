// Reference model and scoreboard of two engines joined by the fabric
`timescale 1ps / 1ps
package tsh_ref_pkg;
  import tb_pkg::*;

  `include "tsh_ref_model.sv"
  `include "tsh_scoreboard.sv"
  `include "tsh_failover_timing.sv"
endpackage
