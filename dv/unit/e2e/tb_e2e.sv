module tb_e2e;

  tb_ord_tbl_check u_ord ();
  tb_e2e_check u_e2e ();

  initial begin
    string test;
    int unsigned seed;
    int errors;
    if (!$value$plusargs("test=%s", test)) test = "ord_hazard";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("test %s seed %0d", test, seed);
    if (test.substr(0, 3) == "ord_") begin
      u_ord.run(test, seed);
      errors = u_ord.errors;
    end else begin
      u_e2e.run_test(test, seed);
      errors = u_e2e.errors;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
