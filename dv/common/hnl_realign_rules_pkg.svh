// Write realigner rules

`ifndef HNL_REALIGN_RULES_PKG_SVH
`define HNL_REALIGN_RULES_PKG_SVH

package hnl_realign_rules_pkg;

  import hnl_pkg::*;
  import hnl_dma_pkg::*;

  localparam int MAX_IN_BEATS = 1 << (XFER_LEN_W - BEAT_LSB);
  localparam int OWED_W = BEATS_W + 2;
  localparam int INDEX_W = BEATS_W + 1;

  // A descriptor that a write client can send: from a request of 1 to
  // 2^24 - 1 bytes, whose last bus beat needs a flush exactly when the
  // request's end lane is not above its start lane
  function automatic logic meta_legal(hnl_realign_meta_t meta);
    return !meta.skip_first && meta.rot == LANE_IDX_W'(0) - meta.head
        && meta.tail != '0 && int'(meta.tail) <= BEAT_BYTES
        && meta.in_beats != '0 && int'(meta.in_beats) <= MAX_IN_BEATS
        && (meta.drop ? !meta.flush : meta.flush == (int'(meta.tail) <= int'(meta.head)));
  endfunction

  // Bus beats of a descriptor, none for a refused request
  function automatic logic [INDEX_W-1:0] out_beats(hnl_realign_meta_t meta);
    return meta.drop ? '0 : INDEX_W'(meta.in_beats) + INDEX_W'(meta.flush);
  endfunction

  // Lanes from a start lane up to an end lane
  function automatic logic [AXI_STRB_W-1:0] lanes(logic [LANE_IDX_W-1:0] start,
                                                  logic [BEAT_BYTE_W-1:0] stop);
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      lanes[lane] = lane >= int'(start) && lane < int'(stop);
    end
  endfunction

  // Strobes that the write client makes of an output beat
  function automatic logic [AXI_STRB_W-1:0] out_strobes(logic first, logic last,
                                                        logic [LANE_IDX_W-1:0] head,
                                                        logic [BEAT_BYTE_W-1:0] tail);
    return lanes(first ? head : '0, last ? tail : BEAT_BYTE_W'(BEAT_BYTES));
  endfunction

  // Bytes of a request that fall in its bus beat of the given index. Every
  // output beat of a descriptor must strobe exactly these.
  function automatic logic [AXI_STRB_W-1:0] range_strobes(hnl_realign_meta_t meta,
                                                          logic [INDEX_W-1:0] index);
    return lanes(index == '0 ? meta.head : '0,
                 index == out_beats(meta) - 1'b1 ? meta.tail : BEAT_BYTE_W'(BEAT_BYTES));
  endfunction

endpackage

`endif
