// One-core build of the subsystem

module hnl_scpcc_top_1core
  import hnl_pkg::*;
  import hnl_stream_pkg::*;
(
    `include "hnl_scpcc_top_ports.svh"
);

  hnl_scpcc_top #(
      .NUM_CORES_P(1)
  ) u_top (
      `include "hnl_scpcc_top_connect.svh"
  );

endmodule
