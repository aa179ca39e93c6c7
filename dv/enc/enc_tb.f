-f rtl/enc/hnl_enc.f
dv/enc/enc_tb.sv
