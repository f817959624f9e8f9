// =============================================================================
// kcf_dpd_cover.sv
// Coverage dump hook bound into the testbench top
// =============================================================================

// The testbenches do not write the coverage database themselves, so the make
// names the top of each build (KCF_DPD_COVER_TOP) and this hook's final block
// writes it. Only a testbench that hands its arguments to Verilator can name
// the test (KCF_DPD_COVER_TESTS), because a plusarg lookup stops any other.
module kcf_dpd_cover_dump;
  import "DPI-C" function void kcf_dpd_cover_dump(
    input string scope,
    input string build,
    input bit    named
  );

`ifdef KCF_DPD_BUILD_SMALL
  localparam string BUILD = "small";
`else
  localparam string BUILD = "large";
`endif

`ifdef KCF_DPD_COVER_TESTS
  localparam bit NAMED = 1'b1;
`else
  localparam bit NAMED = 1'b0;
`endif

  final kcf_dpd_cover_dump($sformatf("%m"), BUILD, NAMED);
endmodule

`ifdef KCF_DPD_COVER_TOP
bind `KCF_DPD_COVER_TOP kcf_dpd_cover_dump u_cover_dump ();
`endif
