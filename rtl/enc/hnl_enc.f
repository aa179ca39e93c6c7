rtl/hnl_pkg.sv
rtl/enc/hnl_enc_pkg.sv
rtl/common/hnl_ram_pkg.sv
rtl/common/hnl_ram_1rw.sv
rtl/enc/hnl_enc_setup.sv
rtl/enc/hnl_enc_loader.sv
rtl/enc/hnl_enc_block_store.sv
rtl/enc/hnl_enc_source.sv
rtl/enc/hnl_enc_puncture.sv
rtl/enc/hnl_enc_parity_half.sv
rtl/enc/hnl_enc_parity.sv
rtl/enc/hnl_enc_emit.sv
rtl/enc/hnl_enc_packer.sv
rtl/enc/hnl_encoder.sv
