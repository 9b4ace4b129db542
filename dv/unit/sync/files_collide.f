-f rtl/common.f
rtl/macro_models/fakeram7_2048x39.sv
rtl/macro_models/fakeram7_256x32.sv
rtl/macro_models/fakeram7_256x256.sv
dv/unit/sync/fakeregfile_128x64.sv
-f rtl/sync/sync.f
dv/unit/sync/tb_ane_sync.sv
