// Register activity window of a toggle-coverage build: clears the counts at one cycle and writes them later.
module mls_activity_window (
    input logic i_clk
);

  longint unsigned cycle_r = 0;
  longint unsigned first = 200000;
  longint unsigned length = 20000;

  initial begin
    void'($value$plusargs("activity_from=%d", first));
    void'($value$plusargs("activity_cycles=%d", length));
  end

  // WINDOW
  // The counts are written from C++, because the simulator has no task that writes
  // coverage in the middle of a run.
  always_ff @(posedge i_clk) begin
    cycle_r <= cycle_r + 1;
    if (cycle_r == first) begin
      $c("vlSymsp->_vm_contextp__->coveragep()->zero();");
    end
    if (cycle_r == first + length) begin
      $c("{ const char* path = std::getenv(\"DV_ACTIVITY_FILE\");",
         " if (path) vlSymsp->_vm_contextp__->coveragep()->write(path); }");
      $display("activity window written: cycles %0d to %0d", first, first + length);
    end
  end

endmodule

bind mls_gnss mls_activity_window u_activity_window (.i_clk(i_clk));
