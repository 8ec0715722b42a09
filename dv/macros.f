dv/macros/fakeram7_2048x39.v
dv/macros/fakeregfile_64x64.v
