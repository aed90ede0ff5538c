-f rtl/cmg.f
dv/macros/fakeregfile_128x64.sv
