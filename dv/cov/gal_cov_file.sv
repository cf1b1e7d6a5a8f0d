// the coverage data of a run goes to <dir>/<unit>[.<test>][.<seed>].dat, so that runs of one
// binary in a loop keep their own files
module gal_cov_file;

  initial begin
    string path;
    string test;
    int seed;

    path = {`GAL_COV_DIR, "/", `GAL_COV_NAME};
    if ($value$plusargs("TEST=%s", test)) begin
      path = {path, ".", test};
    end
    if ($value$plusargs("SEED=%d", seed) || $value$plusargs("seed=%d", seed)) begin
      path = {path, ".", $sformatf("%0d", seed)};
    end
    path = {path, ".dat"};
    $c("vlSymsp->_vm_contextp__->coverageFilename(", path, ");");
  end

endmodule

bind `GAL_COV_TOP gal_cov_file u_cov_file ();
