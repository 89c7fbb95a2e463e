// Random host loads, reloads and code marks for the code-load harness, so the simulator checks its properties.
module mls_code_busy_prove_tb;

  import mls_pkg::*;
  import mls_axi_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned CHANNELS = 4;

  logic                         clk;
  logic                         rst_n;
  logic                         load_start;
  logic        [  ADDR_W-1:0]   load_addr;
  logic        [         8:0]   load_words;
  chan_t                        load_channel;
  chan_state_e                  chan_state   [CHANNELS];
  logic        [CHANNELS-1:0]   code_busy;
  logic                         cw_ready     [   LANES];
  logic        [   SLOTS-1:0]   reload_req   [   LANES];
  logic                         ev_ready;
  logic                         arready;
  logic                         rvalid;
  logic        [         1:0]   rresp;
  logic                         rlast;
  int unsigned                  host_writes;

  mls_code_busy_prove #(
      .CHANNELS(CHANNELS)
  ) u_prove (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_load_start  (load_start),
      .i_load_addr   (load_addr),
      .i_load_words  (load_words),
      .i_load_channel(load_channel),
      .i_chan_state  (chan_state),
      .i_code_busy   (code_busy),
      .i_cw_ready    (cw_ready),
      .i_reload_req  (reload_req),
      .i_ev_ready    (ev_ready),
      .i_m_arready   (arready),
      .i_m_rvalid    (rvalid),
      .i_m_rid       ('0),
      .i_m_rresp     (rresp),
      .i_m_rlast     (rlast)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  // Channels change state and code marks at random while loads run, and the slave answers
  // only the beats it owes
  initial begin
    rst_n        = 1'b0;
    load_start   = 1'b0;
    load_addr    = '0;
    load_words   = '0;
    load_channel = '0;
    code_busy    = '0;
    ev_ready     = 1'b1;
    arready      = 1'b0;
    rvalid       = 1'b0;
    rresp        = RESP_OKAY;
    rlast        = 1'b0;
    host_writes  = 0;
    for (int c = 0; c < int'(CHANNELS); c++) begin
      chan_state[c] = ST_IDLE;
    end
    for (int lane = 0; lane < int'(LANES); lane++) begin
      cw_ready[lane]   = 1'b1;
      reload_req[lane] = '0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      load_start   = !u_prove.load_pending && ($urandom_range(99) < 5);
      load_addr    = ADDR_W'({$urandom, $urandom});
      load_words   = 9'($urandom_range(0, 40));
      load_channel = chan_t'($urandom_range(0, CHANNELS));
      if ($urandom_range(19) == 0) begin
        code_busy = CHANNELS'($urandom);
      end
      if ($urandom_range(49) == 0) begin
        chan_state[$urandom_range(CHANNELS - 1)] = ($urandom_range(1) == 0) ? ST_IDLE : ST_TRACK;
      end
      for (int lane = 0; lane < int'(LANES); lane++) begin
        cw_ready[lane] = ($urandom_range(99) < 70);
        if ($urandom_range(199) == 0) begin
          reload_req[lane] = SLOTS'($urandom_range(0, 3));
        end
      end
      ev_ready = ($urandom_range(99) < 80);
      arready  = ($urandom_range(99) < 60);
      rvalid   = (u_prove.bursts_r != '0) && ($urandom_range(99) < 60);
      rlast    = (u_prove.beats_left_r[0] == 9'd1);
      rresp    = ($urandom_range(199) == 0) ? RESP_SLVERR : RESP_OKAY;
      @(posedge clk);
      if (rst_n && u_prove.host_write) begin
        host_writes++;
      end
      @(negedge clk);
    end

    if (host_writes == 0) begin
      $error("no host load wrote the code memory");
    end
    $display("code busy: %0d host load writes checked", host_writes);
    $finish;
  end

endmodule
