module sbm_coverage_dump;

  import "DPI-C" function void sbm_coverage_write();

  // The harness owns the simulation context and frees it on exit, so the counts are written
  // from a final block, which still runs inside that context.
  final sbm_coverage_write();

endmodule

bind sbm_top sbm_coverage_dump u_coverage_dump ();
