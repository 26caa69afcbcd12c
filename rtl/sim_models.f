rtl/common/model/fakeram7_256x32.sv
