// Random legal traffic for the ring index harness, so the simulator checks its properties.
module mls_dma_rings_prove_tb;

  import mls_axi_pkg::*;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned RINGS = 3;

  logic                      clk;
  logic                      rst_n;
  logic        [  RINGS-1:0] restart;
  logic        [  RINGS-1:0] disable_ring;
  logic        [RINGS*2-1:0] size_log;
  logic        [RINGS*4-1:0] rd_step;
  logic                      meas_valid;
  logic                      corr_valid;
  logic                      acq_valid;
  logic                      loop_ev_valid;
  logic                      ver_ev_valid;
  logic                      tb_ev_valid;
  logic                      load_ev_valid;
  logic                      req_ready;
  logic                      w_done;
  logic        [        1:0] w_ring;
  logic                      b_valid;
  logic        [        1:0] b_ring;
  logic                      b_ok;
  int unsigned               published;
  int unsigned               rolled_back;
  int unsigned               refused;

  mls_dma_rings_prove u_prove (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_restart      (restart),
      .i_disable      (disable_ring),
      .i_size_log     (size_log),
      .i_rd_step      (rd_step),
      .i_meas_valid   (meas_valid),
      .i_corr_valid   (corr_valid),
      .i_acq_valid    (acq_valid),
      .i_loop_ev_valid(loop_ev_valid),
      .i_ver_ev_valid (ver_ev_valid),
      .i_tb_ev_valid  (tb_ev_valid),
      .i_load_ev_valid(load_ev_valid),
      .i_req_ready    (req_ready),
      .i_w_done       (w_done),
      .i_w_ring       (w_ring),
      .i_b_valid      (b_valid),
      .i_b_ring       (b_ring),
      .i_b_ok         (b_ok)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  // The host restarts idle rings and reads at random, and the write engine completes data
  // in issue order and answers each ring in its own order
  initial begin
    rst_n         = 1'b0;
    restart       = '0;
    disable_ring  = '0;
    size_log      = '0;
    rd_step       = '0;
    meas_valid    = 1'b0;
    corr_valid    = 1'b0;
    acq_valid     = 1'b0;
    loop_ev_valid = 1'b0;
    ver_ev_valid  = 1'b0;
    tb_ev_valid   = 1'b0;
    load_ev_valid = 1'b0;
    req_ready     = 1'b0;
    w_done        = 1'b0;
    w_ring        = '0;
    b_valid       = 1'b0;
    b_ring        = '0;
    b_ok          = 1'b1;
    published     = 0;
    rolled_back   = 0;
    refused       = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic slow_host;
      slow_host = (cycle / 500) % 2 == 1;

      // host
      for (int r = 0; r < RINGS; r++) begin
        logic [31:0] unread;
        unread = u_prove.wr_index[r] - u_prove.rd_index_r[r];
        restart[r] = !u_prove.enable_r[r] && (u_prove.in_flight_r[r] == '0) &&
            ($urandom_range(19) == 0);
        disable_ring[r] = ($urandom_range(999) == 0);
        size_log[2*r+:2] = 2'($urandom);
        rd_step[4*r+:4] = slow_host ? 4'd0 : 4'($urandom_range(unread));
      end

      // sources
      meas_valid    = ($urandom_range(99) < 40);
      corr_valid    = ($urandom_range(99) < 30);
      acq_valid     = ($urandom_range(99) < 5);
      loop_ev_valid = ($urandom_range(99) < 10);
      ver_ev_valid  = ($urandom_range(99) < 5);
      tb_ev_valid   = ($urandom_range(99) < 5);
      load_ev_valid = ($urandom_range(99) < 5);

      // write engine
      req_ready     = (32'(u_prove.total_in_flight) < MAX_WRITES) && ($urandom_range(99) < 70);
      w_done        = (u_prove.w_count_r != '0) && ($urandom_range(99) < 50);
      w_ring        = u_prove.w_order_r[u_prove.w_head_r];
      b_valid       = 1'b0;
      b_ring        = '0;
      begin
        int unsigned first;
        first = $urandom_range(RINGS - 1);
        for (int step = 0; step < RINGS; step++) begin
          int unsigned r;
          r = (first + step) % RINGS;
          if (!b_valid && (u_prove.w_done_r[r] != '0) && ($urandom_range(99) < 60)) begin
            b_valid = 1'b1;
            b_ring  = 2'(r);
          end
        end
      end
      b_ok = ($urandom_range(199) != 0);

      @(posedge clk);
      published += $countones(u_prove.answer_ok);
      rolled_back += $countones(u_prove.answer_error);
      for (int r = 0; r < RINGS; r++) begin
        if (u_prove.req_valid && (32'(u_prove.req_ring) == r) && !req_ready) begin
          refused++;
        end
      end
      @(negedge clk);
    end

    if (published == 0 || rolled_back == 0) begin
      $error("traffic too thin: %0d records published, %0d roll-backs", published, rolled_back);
    end
    $display("dma rings: %0d records published, %0d roll-backs, %0d requests held", published,
             rolled_back, refused);
    $finish;
  end

endmodule
