// One-core netlist under the top's name

module hnl_scpcc_top
  import hnl_pkg::*;
  import hnl_stream_pkg::*;
#(
    parameter int NUM_CORES_P = 1
) (
    `include "hnl_scpcc_top_ports.svh"
);

  hnl_scpcc_top_1core u_netlist (
      `include "hnl_scpcc_top_connect.svh"
  );

  // Assertions
  if (NUM_CORES_P != 1) begin : g_core_count_check
    $error("%m: the netlist holds one core, not %0d", NUM_CORES_P);
  end

endmodule
