// Top-level testbench

module mk_tb_top #(
    parameter int READERS = 1,
    parameter int ENGINES = 2,
    parameter int SLOTS = 8,
    parameter int RECOVERY_SLOTS = 2,
    parameter int Z = 256
);

  // One channel and harness for every test, each test bound in by its own file
  mk_tb_harness #(
      .READERS       (READERS),
      .ENGINES       (ENGINES),
      .SLOTS         (SLOTS),
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .Z             (Z)
  ) h ();

  // Shared environments
  rt_env rt ();
  write_env wr ();
  rt_model_env model ();
  rec_env rec ();
  rt_tdmr_env #(.READERS(READERS)) td ();

`ifdef MK_FUNC_COVER
  // Functional coverage, built only by make coverage-func
  mk_tb_cover cov ();
`endif

endmodule
