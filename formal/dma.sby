[tasks]
dma_rd_page
dma_rd_limit
dma_rd_match
dma_wr_page
dma_wr_limit
dma_wr_match
dma_wr_bounds

[options]
dma_rd_page: mode prove
dma_rd_page: depth 2
dma_rd_limit: mode prove
dma_rd_limit: depth 2
dma_rd_match: mode prove
dma_rd_match: depth 2
dma_wr_page: mode prove
dma_wr_page: depth 2
dma_wr_limit: mode prove
dma_wr_limit: depth 2
dma_wr_match: mode bmc
dma_wr_match: depth 24
dma_wr_bounds: mode bmc
dma_wr_bounds: depth 24

[engines]
dma_rd_page: smtbmc yices
dma_rd_limit: smtbmc yices
dma_rd_match: smtbmc yices
dma_wr_page: smtbmc bitwuzla
dma_wr_limit: smtbmc bitwuzla
dma_wr_match: abc bmc3
dma_wr_bounds: smtbmc bitwuzla

[script]
dma_rd_page: read_slang -D HNL_FV_PAGE -f dma.f hnl_fv_dma_rd.sv --top hnl_fv_dma_rd
dma_rd_limit: read_slang -D HNL_FV_LIMIT -f dma.f hnl_fv_dma_rd.sv --top hnl_fv_dma_rd
dma_rd_match: read_slang -D HNL_FV_MATCH -f dma.f hnl_fv_dma_rd.sv --top hnl_fv_dma_rd
dma_wr_page: read_slang -D HNL_FV_PAGE -f dma.f hnl_fv_dma_wr.sv --top hnl_fv_dma_wr
dma_wr_limit: read_slang -D HNL_FV_LIMIT -f dma.f hnl_fv_dma_wr.sv --top hnl_fv_dma_wr
dma_wr_match: read_slang -D HNL_FV_MATCH -f dma.f hnl_fv_dma_wr.sv --top hnl_fv_dma_wr
dma_wr_bounds: read_slang -D HNL_FV_BOUNDS -f dma.f hnl_fv_dma_wr.sv --top hnl_fv_dma_wr
dma_rd_page: prep -top hnl_fv_dma_rd
dma_rd_limit: prep -top hnl_fv_dma_rd
dma_rd_match: prep -top hnl_fv_dma_rd
dma_wr_page: prep -top hnl_fv_dma_wr
dma_wr_limit: prep -top hnl_fv_dma_wr
dma_wr_match: prep -top hnl_fv_dma_wr
dma_wr_bounds: prep -top hnl_fv_dma_wr

# The bounds table only matters to the bounds proof: elsewhere its read data is left free
dma_wr_page: cutpoint hnl_fv_dma_wr/t:$mem_v2 hnl_fv_dma_wr/*u_table* %i
dma_wr_limit: cutpoint hnl_fv_dma_wr/t:$mem_v2 hnl_fv_dma_wr/*u_table* %i
dma_wr_match: cutpoint hnl_fv_dma_wr/t:$mem_v2 hnl_fv_dma_wr/*u_table* %i

[files]
../build/formal/dma.f
hnl_fv_dma_rd.sv
hnl_fv_dma_wr.sv
