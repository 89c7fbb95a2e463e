// Random legal dumps and loads for the channel state machine harness, so the simulator checks its properties.
module mls_loop_fsm_prove_tb;

  import mls_pkg::*;
  import mls_loop_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned CHANNELS = 2;

  logic                clk;
  logic                rst_n;
  logic                eval;
  chan_t               channel;
  logic                good;
  logic                fault;
  logic                error;
  logic signed  [15:0] pli;
  logic         [31:0] envelope;
  recover_cfg_t        recover;
  logic                set;
  chan_t               set_channel;
  chan_state_e         set_state;
  logic                set_keep;
  int unsigned         losses;
  int unsigned         lost;
  int unsigned         returns;

  mls_loop_fsm_prove #(
      .CHANNELS(CHANNELS)
  ) u_prove (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_eval       (eval),
      .i_channel    (channel),
      .i_good       (good),
      .i_fault      (fault),
      .i_error      (error),
      .i_pli        (pli),
      .i_envelope   (envelope),
      .i_recover    (recover),
      .i_set        (set),
      .i_set_channel(set_channel),
      .i_set_state  (set_state),
      .i_set_keep   (set_keep)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  // Lock tests fall above, between and below the thresholds, and a reacquisition load answers
  // only a channel in REACQ
  initial begin
    rst_n       = 1'b0;
    eval        = 1'b0;
    channel     = '0;
    good        = 1'b0;
    fault       = 1'b0;
    error       = 1'b0;
    pli         = '0;
    envelope    = '0;
    set         = 1'b0;
    set_channel = '0;
    set_state   = ST_IDLE;
    set_keep    = 1'b0;
    losses      = 0;
    lost        = 0;
    returns     = 0;
    recover     = '0;
    recover.coast_window   = RECOVER_W'($urandom_range(3));
    recover.return_dumps   = COUNT_W'($urandom_range(3));
    recover.pullin_limit   = RECOVER_W'($urandom_range(3, 2));
    recover.reacq_timeout  = RECOVER_W'($urandom_range(3));
    recover.reacq_attempts = COUNT_W'($urandom_range(2));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int unsigned pick;
      eval        = 1'b0;
      set         = 1'b0;
      set_keep    = 1'b0;
      set_state   = ST_PULL_IN;
      channel     = chan_t'($urandom_range(CHANNELS - 1));
      set_channel = chan_t'($urandom_range(CHANNELS - 1));
      pick        = $urandom_range(99);
      if (pick < 70) begin
        eval  = 1'b1;
        good  = ($urandom_range(99) < 75);
        fault = !good && ($urandom_range(99) < 10);
        error = ($urandom_range(999) == 0);
        // Strong dumps are the more common, so that a channel passes its
        // pull-in before the pull-in limit ends it in LOST.
        case ($urandom_range(3))
          0: pli = 16'sd10;
          1: pli = 16'sd70;
          default: pli = 16'sd200;
        endcase
        envelope = ($urandom_range(99) < 70) ? 32'd2000 : 32'd10;
      end else if (pick < 80) begin
        #1;
        if (u_prove.set_state_now == ST_REACQ) begin
          set      = 1'b1;
          set_keep = 1'b1;
        end
      end else if (pick < 82) begin
        set = 1'b1;
        case ($urandom_range(2))
          0: set_state = ST_IDLE;
          1: set_state = ST_ERROR;
          default: set_state = ST_PULL_IN;
        endcase
      end
      @(posedge clk);
      if (rst_n && eval && u_prove.ev_loss) begin
        losses++;
      end
      if (rst_n && eval && u_prove.ev_lost) begin
        lost++;
      end
      if (rst_n && eval && u_prove.ev_track && u_prove.open) begin
        returns++;
      end
      @(negedge clk);
    end

    if (losses == 0) begin
      $error("no loss of lock in the run");
    end
    $display("loop fsm: %0d losses, %0d returns to TRACK, %0d LOST", losses, returns, lost);
    $finish;
  end

endmodule
