// =============================================================================
// models.f
// Simulation models of the ASAP7 macros
// =============================================================================
dv/models/asap7/fu_asap7_regfile_model.v
dv/models/asap7/fu_asap7_sram_model.v
dv/models/asap7/fakeram7_128x64.v
dv/models/asap7/fakeram7_2048x39.v
dv/models/asap7/fakeram7_256x256.v
dv/models/asap7/fakeram7_256x32.v
dv/models/asap7/fakeram7_256x34.v
dv/models/asap7/fakeram7_64x21.v
dv/models/asap7/fakeram7_64x25.v
dv/models/asap7/fakeram7_64x256.v
dv/models/asap7/fakeram7_64x28.v
dv/models/asap7/fakeram_256x128.v
dv/models/asap7/fakeram_256x64.v
dv/models/asap7/fakeram_32x46.v
dv/models/asap7/fakeram_512x8.v
dv/models/asap7/fakeram_64x20.v
dv/models/asap7/fakeram_64x22.v
dv/models/asap7/fakeregfile_128x64.v
dv/models/asap7/fakeregfile_32x46.v
dv/models/asap7/fakeregfile_64x64.v
