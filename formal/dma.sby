[tasks]
dma_rd_page
dma_rd_limit
dma_rd_match
dma_rd_inside
dma_wr_page
dma_wr_limit
dma_wr_match
dma_wr_match_cover
dma_wr_room_fault
dma_wr_room
dma_wr_bounds
dma_wr_strobe
dma_wr_realign

[options]
# Take the time limit that make gives
--pycode-begin--
import os
if "HNL_FORMAL_TIMEOUT" in os.environ:
    output("timeout " + os.environ["HNL_FORMAL_TIMEOUT"])
--pycode-end--
dma_rd_page: mode prove
dma_rd_page: depth 2
dma_rd_limit: mode prove
dma_rd_limit: depth 2
dma_rd_match: mode prove
dma_rd_match: depth 2
dma_rd_inside: mode prove
dma_rd_inside: depth 2
dma_wr_page: mode prove
dma_wr_page: depth 2
dma_wr_limit: mode prove
dma_wr_limit: depth 2
dma_wr_match: mode bmc
dma_wr_match: depth 24
dma_wr_match_cover: mode cover
dma_wr_match_cover: depth 24
dma_wr_room_fault: mode bmc
dma_wr_room_fault: depth 130
dma_wr_room: mode prove
dma_wr_room: depth 2
dma_wr_bounds: mode prove
dma_wr_bounds: depth 2
dma_wr_strobe: mode prove
dma_wr_strobe: depth 2
dma_wr_realign: mode prove
dma_wr_realign: depth 2

[engines]
dma_rd_page: smtbmc yices
dma_rd_limit: smtbmc yices
dma_rd_match: smtbmc bitwuzla
dma_rd_inside: smtbmc bitwuzla
dma_wr_page: smtbmc bitwuzla
dma_wr_limit: smtbmc bitwuzla
dma_wr_match: abc bmc3
dma_wr_match_cover: smtbmc bitwuzla
# The overflow needs about 110 steps from reset, so the fault run checks from step 88 on
dma_wr_room_fault: abc bmc3 -S 88
dma_wr_room: smtbmc bitwuzla
dma_wr_bounds: smtbmc bitwuzla
dma_wr_strobe: smtbmc bitwuzla
dma_wr_realign: smtbmc bitwuzla

[script]
dma_rd_page: read_slang -D HNL_FV_PAGE -f dma.f hnl_fv_dma_track.sv hnl_fv_dma_rd.sv --top hnl_fv_dma_rd
dma_rd_limit: read_slang -D HNL_FV_LIMIT -f dma.f hnl_fv_dma_track.sv hnl_fv_dma_rd.sv --top hnl_fv_dma_rd
dma_rd_match: read_slang -D HNL_FV_MATCH -f dma.f hnl_fv_dma_track.sv hnl_fv_dma_rd.sv --top hnl_fv_dma_rd
dma_rd_inside: read_slang -D HNL_FV_INSIDE -f dma.f hnl_fv_dma_track.sv hnl_fv_dma_rd.sv --top hnl_fv_dma_rd
dma_wr_page: read_slang -D HNL_FV_PAGE -f dma.f hnl_fv_dma_track.sv hnl_fv_dma_wr.sv --top hnl_fv_dma_wr
dma_wr_limit: read_slang -D HNL_FV_LIMIT -f dma.f hnl_fv_dma_track.sv hnl_fv_dma_wr.sv --top hnl_fv_dma_wr
dma_wr_match: read_slang -D HNL_FV_MATCH -f dma.f hnl_fv_dma_track.sv hnl_fv_dma_wr.sv --top hnl_fv_dma_wr
dma_wr_match_cover: read_slang -D HNL_FV_MATCH_COVER -f dma.f hnl_fv_dma_track.sv hnl_fv_dma_wr.sv --top hnl_fv_dma_wr
dma_wr_room_fault: read_slang -D HNL_FV_ROOM -D HNL_FV_ROOM_STEER -D HNL_FV_ROOM_DIRECT -f fault.f hnl_fv_dma_track.sv hnl_fv_dma_wr.sv --top hnl_fv_dma_wr
dma_wr_room: read_slang -D HNL_FV_ROOM -f dma.f hnl_fv_dma_track.sv hnl_fv_dma_wr.sv --top hnl_fv_dma_wr
dma_wr_bounds: read_slang -D HNL_FV_BOUNDS -f dma.f hnl_fv_dma_track.sv hnl_fv_dma_wr.sv --top hnl_fv_dma_wr
dma_wr_strobe: read_slang -D HNL_FV_STROBE -D HNL_FV_REALIGN_CUT -f dma.f hnl_fv_dma_track.sv hnl_realign_rules_pkg.svh hnl_fv_realign_rules.sv hnl_fv_dma_wr.sv --top hnl_fv_dma_wr
dma_wr_realign: read_slang -f dma.f hnl_realign_rules_pkg.svh hnl_fv_realign_rules.sv hnl_fv_realign.sv --top hnl_fv_realign
dma_rd_page: prep -top hnl_fv_dma_rd
dma_rd_limit: prep -top hnl_fv_dma_rd
dma_rd_match: prep -top hnl_fv_dma_rd
dma_rd_inside: prep -top hnl_fv_dma_rd
dma_wr_page: prep -top hnl_fv_dma_wr
dma_wr_limit: prep -top hnl_fv_dma_wr
dma_wr_match: prep -top hnl_fv_dma_wr
dma_wr_match_cover: prep -top hnl_fv_dma_wr
dma_wr_room_fault: prep -top hnl_fv_dma_wr
dma_wr_room: prep -top hnl_fv_dma_wr
dma_wr_bounds: prep -top hnl_fv_dma_wr
dma_wr_strobe: prep -top hnl_fv_dma_wr
dma_wr_realign: prep -top hnl_fv_realign

# The write clients' realigners are cut out of the strobe proof: their outputs are
# left free and constrained by the rules that the realigner's own proof asserts
dma_wr_strobe: cutpoint hnl_fv_dma_wr/w:*u_realign.o_*

# The bounds table only matters to the bounds proof: elsewhere its read data is left free
dma_wr_strobe: cutpoint hnl_fv_dma_wr/t:$mem_v2 hnl_fv_dma_wr/*u_table* %i
dma_wr_page: cutpoint hnl_fv_dma_wr/t:$mem_v2 hnl_fv_dma_wr/*u_table* %i
dma_wr_limit: cutpoint hnl_fv_dma_wr/t:$mem_v2 hnl_fv_dma_wr/*u_table* %i
dma_wr_match: cutpoint hnl_fv_dma_wr/t:$mem_v2 hnl_fv_dma_wr/*u_table* %i
dma_wr_match_cover: cutpoint hnl_fv_dma_wr/t:$mem_v2 hnl_fv_dma_wr/*u_table* %i
dma_wr_room: cutpoint hnl_fv_dma_wr/t:$mem_v2 hnl_fv_dma_wr/*u_table* %i
dma_wr_room_fault: cutpoint hnl_fv_dma_wr/t:$mem_v2 hnl_fv_dma_wr/*u_table* %i

[files]
../build/formal/dma.f
../build/formal/fault.f
hnl_fv_dma_track.sv
hnl_fv_dma_rd.sv
hnl_fv_dma_wr.sv
../dv/common/hnl_realign_rules_pkg.svh
hnl_fv_realign_rules.sv
hnl_fv_realign.sv
