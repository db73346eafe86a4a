// =============================================================================
// models.f
// Simulation models of the ASAP7 macros
// =============================================================================
dv/models/asap7/fu_asap7_regfile_model.v
dv/models/asap7/fakeregfile_128x64.v
dv/models/asap7/fakeregfile_32x46.v
dv/models/asap7/fakeregfile_64x64.v
