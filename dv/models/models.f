dv/models/asap7_fakeram_model.v
dv/models/asap7_fakeregfile_model.v
dv/models/fakeram7_128x64.v
dv/models/fakeram7_2048x39.v
dv/models/fakeram7_256x256.v
dv/models/fakeram7_256x32.v
dv/models/fakeram7_256x34.v
dv/models/fakeram7_64x21.v
dv/models/fakeram7_64x25.v
dv/models/fakeram7_64x256.v
dv/models/fakeram7_64x28.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_32x46.v
dv/models/fakeregfile_64x64.v
