dv/models/bl_fakeram_model.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_64x256.sv
