dv/gls/atl_gls_regfile.sv
dv/gls/atl_gls_ram.sv
dv/gls/fakeregfile_128x64.sv
dv/gls/fakeregfile_64x64.sv
dv/gls/fakeregfile_32x46.sv
dv/gls/fakeram_512x8.sv
dv/gls/fakeram7_256x32.sv
dv/gls/fakeram_256x64.sv
dv/gls/fakeram7_2048x39.sv
