// A broken design times out every later transfer one at a time and reaches
// the watchdog only after minutes, so the run stops after a few errors.
module apb_error_limit;
  localparam int Limit = 10;

  always @(tb.errors) begin
    if (tb.errors >= Limit) $fatal(1, "FAIL: stopped at %0d errors", tb.errors);
  end
endmodule

bind tb apb_error_limit u_error_limit ();
