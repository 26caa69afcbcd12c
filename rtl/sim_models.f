rtl/common/model/fakeram7_256x32.sv
rtl/common/model/fakeregfile_32x46.sv
rtl/common/model/fakeregfile_128x64.sv
