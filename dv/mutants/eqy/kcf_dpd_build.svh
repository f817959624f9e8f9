// =============================================================================
// kcf_dpd_build.svh
// DPD build selection for the equivalence runs
// =============================================================================

// The small run of every row defines KCF_BUILD_SMALL, so the DPD rows read
// this file first, in one unit, to select the small DPD build as well.
`ifdef KCF_BUILD_SMALL
`define KCF_DPD_BUILD_SMALL
`endif
