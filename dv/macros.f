dv/macros/fakeram7_64x21.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeregfile_64x64.v
