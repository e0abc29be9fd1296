+define+BW_MACROS
-f rtl/bw_gnn.f
rtl/bw_macro_sp.v
rtl/bw_macro_1r1w.v
syn/macros/fakeram7_256x256.v
syn/macros/fakeram7_2048x39.v
syn/macros/fakeram7_256x32.v
syn/macros/fakeregfile_128x64.v
