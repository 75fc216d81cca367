dv/models/asap7/DFFASRHQNx1_ASAP7_75t_R.sv
dv/models/asap7/ICGx1_ASAP7_75t_R.sv
dv/models/asap7/dhn_fakeram_model.sv
dv/models/asap7/dhn_fakeregfile_model.sv
dv/models/asap7/fakeram7_128x64.sv
dv/models/asap7/fakeram7_2048x39.sv
dv/models/asap7/fakeram7_256x32.sv
dv/models/asap7/fakeram7_256x34.sv
dv/models/asap7/fakeram7_64x256.sv
dv/models/asap7/fakeram_256x128.sv
dv/models/asap7/fakeram_256x64.sv
dv/models/asap7/fakeram_512x8.sv
dv/models/asap7/fakeregfile_128x64.sv
dv/models/asap7/fakeregfile_32x46.sv
dv/models/asap7/fakeregfile_64x64.sv
