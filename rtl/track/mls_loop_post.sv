// Update posts, correlator records and reacquisition requests of the loop engine.
module mls_loop_post
  import mls_pkg::*;
  import mls_loop_pkg::*;
#(
    parameter int unsigned CHANNELS = 32
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [31:0] i_update_delay,
    input logic [31:0] i_cycle,
    input logic [31:0] i_head_start,

    // ERROR ENTRY ON A RELOAD REPORT
    input logic   i_error,
    input chan_t  i_error_channel,
    input stime_t i_error_sample,

    // COMMANDS AND STATE LOADS
    input logic        i_command,       // a start, stop or state load is served
    input logic        i_load,          // and it is a start or state load
    input chan_t       i_load_channel,
    input stime_t      i_load_apply,
    input chan_phase_t i_load_phase,

    // DUMP COMMIT
    input logic               i_commit,
    input dump_t              i_dump,
    input logic               i_post,
    input logic               i_set_rates,
    input logic signed [31:0] i_carr_rate,
    input logic signed [31:0] i_code_rate,
    input logic               i_step,
    input logic signed [ 7:0] i_step_sixteenths,
    input chan_state_e        i_next_state,
    input logic               i_slip,
    input sync_word_t         i_sync,
    input logic               i_request,
    input logic signed [31:0] i_pll,
    input logic signed [31:0] i_fll,
    input logic signed [31:0] i_dll,
    input logic signed [15:0] i_pli,
    input logic        [15:0] i_cn0,

    // OUTPUTS
    output logic                      o_upd_valid     [LANES],
    output logic         [SLOT_W-1:0] o_upd_slot      [LANES],
    output pend_update_t              o_upd           [LANES],
    output logic                      o_corr_valid,
    output corr_rec_t                 o_corr,
    output logic                      o_vreq_valid,
    output estimate_t                 o_vreq,
    output logic         [      31:0] o_update_latency
);

  localparam int unsigned LANE_CHANNELS = CHANNELS / LANES;

  // UPDATE POSTING
  logic         post_valid;
  chan_t        post_channel;
  pend_update_t post;
  stime_t       dump_apply;
  logic         rates_now;

  always_comb begin
    dump_apply   = i_dump.sample + stime_t'(i_update_delay);
    rates_now    = i_post && i_set_rates;
    post_valid   = 1'b0;
    post_channel = i_dump.channel;
    post         = '0;
    if (i_error) begin
      post_valid        = 1'b1;
      post_channel      = i_error_channel;
      post.apply        = i_error_sample + stime_t'(i_update_delay);
      post.status.state = ST_ERROR;
    end else if (i_command) begin
      post_valid   = 1'b1;
      post_channel = i_load_channel;
      post.apply   = i_load_apply;
      if (i_load) begin
        post.set_rates    = 1'b1;
        post.carr_rate    = i_load_phase.carr_rate;
        post.code_rate    = i_load_phase.code_rate;
        post.load         = 1'b1;
        post.phase        = i_load_phase;
        post.status.state = ST_PULL_IN;
      end else begin
        post.status.state = ST_IDLE;
      end
    end else if (i_commit && i_post) begin
      post_valid             = 1'b1;
      post.apply             = dump_apply;
      post.set_rates         = i_set_rates;
      post.carr_rate         = i_set_rates ? i_carr_rate : '0;
      post.code_rate         = i_set_rates ? i_code_rate : '0;
      post.step              = i_step;
      post.step_sixteenths   = i_step_sixteenths;
      post.status.state      = i_next_state;
      post.status.slip       = i_slip;
      post.status.sync       = i_sync.sync;
      post.status.sec_invert = i_sync.sec_invert;
      // The lane takes the shift only from the update that raises its sync bit, and a later post
      // replaces an unapplied one, so the shift goes out until the dumps show sync.
      if (i_sync.sync && !i_dump.status.sync) begin
        post.phase.sec_index = i_sync.sec_shift;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_post
    logic                      upd_valid_r;
    logic         [SLOT_W-1:0] upd_slot_r;
    pend_update_t              upd_r;
    logic                      in_lane;

    assign in_lane = ((32'(post_channel) >= LANE_CHANNELS) == (lane == 1));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        upd_valid_r <= 1'b0;
      end else begin
        upd_valid_r <= post_valid && in_lane;
      end
    end

    always_ff @(posedge i_clk) begin
      if (post_valid && in_lane) begin
        upd_slot_r <= SLOT_W'(32'(post_channel) - ((lane == 1) ? LANE_CHANNELS : 0));
        upd_r      <= post;
      end
    end

    assign o_upd_valid[lane] = upd_valid_r;
    assign o_upd_slot[lane]  = upd_slot_r;
    assign o_upd[lane]       = upd_r;
  end

  // LATENCY
  logic [31:0] latency_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latency_r <= '0;
    end else if (i_commit && i_post && ((i_cycle - i_head_start + 1'b1) > latency_r)) begin
      latency_r <= i_cycle - i_head_start + 1'b1;
    end
  end

  assign o_update_latency = latency_r;

  // CORRELATOR RECORD
  logic      corr_valid_r;
  corr_rec_t corr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_valid_r <= 1'b0;
    end else begin
      corr_valid_r <= i_commit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_commit) begin
      corr_r           <= '0;
      corr_r[0][7:0]   <= REC_CORR;
      corr_r[0][15:8]  <= 8'(i_dump.channel);
      corr_r[0][18:16] <= i_next_state;
      corr_r[0][24]    <= i_dump.fe_fault || i_dump.parity || i_dump.reload;
      corr_r[0][25]    <= i_dump.parity;
      corr_r[0][26]    <= i_dump.saturated;
      corr_r[0][27]    <= i_dump.status.sync;
      corr_r[0][28]    <= i_dump.reload;
      corr_r[0][29]    <= i_dump.fe_fault;
      corr_r[1]        <= i_dump.sample;
      for (int arm = 0; arm < ARMS; arm++) begin
        corr_r[2+arm] <= {i_dump.acc[arm+ARMS], i_dump.acc[arm]};
      end
      corr_r[8] <= {i_fll, i_pll};
      corr_r[9] <= {i_pli, i_cn0, i_dll};
      if (rates_now) begin
        corr_r[10] <= {i_code_rate, i_carr_rate};
      end
      if (i_post) begin
        corr_r[11] <= dump_apply;
      end
    end
  end

  assign o_corr_valid = corr_valid_r;
  assign o_corr       = corr_r;

  // REACQUISITION REQUEST
  // The phase fields of a dump hold the state after its last sample, which is the state at the
  // next sample, so the estimate names that sample.
  logic      vreq_valid_r;
  estimate_t vreq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vreq_valid_r <= 1'b0;
    end else begin
      vreq_valid_r <= i_commit && i_request;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_commit && i_request) begin
      vreq_r.channel <= i_dump.channel;
      vreq_r.sample  <= i_dump.sample + 1'b1;
      vreq_r.phase   <= i_dump.phase;
    end
  end

  assign o_vreq_valid = vreq_valid_r;
  assign o_vreq       = vreq_r;

  // The sign fields of the sync word belong to the sync task.
  logic unused;
  assign unused = ^{i_sync.sign_window, i_sync.sign_count, i_sync.sign_index};

`ifndef SYNTHESIS
  property p_one_post;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_upd_valid[0] && o_upd_valid[1]);
  endproperty
  a_one_post :
  assert property (p_one_post);

  property p_one_source;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_commit && (i_error || i_command));
  endproperty
  a_one_source :
  assert property (p_one_source);
`endif

endmodule
