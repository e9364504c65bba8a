// =============================================================================
// sim_models.f : simulation models of hard macros
// =============================================================================
dv/models/fakeregfile_128x64.v
