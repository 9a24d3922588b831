dv/macros/fakeram_models.sv
dv/macros/fakeregfile_models.sv
