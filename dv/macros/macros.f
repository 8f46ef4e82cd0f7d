dv/macros/fakeregfile_128x64.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeregfile_32x46.v
