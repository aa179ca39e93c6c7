rtl/common/models/hnl_model_regfile.sv
rtl/common/models/hnl_model_sram.sv
rtl/common/models/ICGx1_ASAP7_75t_R.sv
rtl/common/models/fakeram7_128x64.sv
rtl/common/models/fakeram7_2048x39.sv
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeram7_256x32.sv
rtl/common/models/fakeram7_256x34.sv
rtl/common/models/fakeram7_64x21.sv
rtl/common/models/fakeram7_64x25.sv
rtl/common/models/fakeram7_64x256.sv
rtl/common/models/fakeram7_64x28.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/common/models/fakeregfile_32x46.sv
rtl/common/models/fakeregfile_64x64.sv
