dv/ram/fakeram7_core.v
dv/ram/fakeram7_64x256.v
dv/ram/fakeram7_256x256.v
dv/ram/fakeram7_128x64.v
dv/ram/fakeregfile_128x64.v
