+define+LV_RAM_MACROS
../../rtl/common/lv_ram_sp.v
../../rtl/common/lv_ram_tp.v
../models/fakeram7_128x64.v
../models/fakeram7_256x32.v
../models/fakeregfile_32x46.v
../models/fakeregfile_64x64.v
../models/fakeregfile_128x64.v
tb_ram_map.sv
