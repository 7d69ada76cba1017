// ============================================================================
// capture_model_tb.sv : runs the model's trigger capture checks
// ============================================================================

module capture_model_tb;
  import "DPI-C" function int hly_capture_model_test();

  initial begin
    if (hly_capture_model_test() == 0) $display("TEST PASSED");
    else $error("capture model checks failed");
    $finish;
  end
endmodule
