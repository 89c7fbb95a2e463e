// Proof harness of the code-load read engine: no host load into a code in use.
module mls_code_busy_prove
  import mls_pkg::*;
  import mls_axi_pkg::*;
#(
    parameter int unsigned CHANNELS = 4
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_load_start,
    input logic        [  ADDR_W-1:0]   i_load_addr,
    input logic        [         8:0]   i_load_words,
    input chan_t                        i_load_channel,
    input chan_state_e                  i_chan_state   [CHANNELS],
    input logic        [CHANNELS-1:0]   i_code_busy,
    input logic                         i_cw_ready     [   LANES],
    input logic        [   SLOTS-1:0]   i_reload_req   [   LANES],
    input logic                         i_ev_ready,
    input logic                         i_m_arready,
    input logic                         i_m_rvalid,
    input logic        [    ID_W-1:0]   i_m_rid,
    input logic        [         1:0]   i_m_rresp,
    input logic                         i_m_rlast
);

  localparam int unsigned LANE_CHANNELS = CHANNELS / LANES;

  logic                load_pending;
  logic                load_result_valid;
  logic [         1:0] load_result;
  logic [CHANNELS-1:0] load_busy;
  logic                cw_valid        [LANES];
  code_addr_t          cw_addr         [LANES];
  code_word_t          cw_data         [LANES];
  logic                cw_corrupt      [LANES];
  logic                reload_done     [LANES];
  logic [  SLOT_W-1:0] reload_slot     [LANES];
  logic                reload_ok       [LANES];
  logic                ev_valid;
  event_t              ev;
  logic                flag_done;
  logic                flag_failed;
  logic                flag_reload_failed;
  logic                err_read;
  logic                err_refused;
  logic                m_arvalid;
  logic [    ID_W-1:0] m_arid;
  logic [  ADDR_W-1:0] m_araddr;
  logic [         7:0] m_arlen;
  logic [         2:0] m_arsize;
  logic [         1:0] m_arburst;
  logic [         3:0] m_arcache;
  logic [         2:0] m_arprot;
  logic                m_rready;

  mls_dma_axi_rd #(
      .CHANNELS  (CHANNELS),
      .CODE_CHIPS(1023)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_time              ('0),
      .i_load_start        (i_load_start),
      .i_load_addr         (i_load_addr),
      .i_load_words        (i_load_words),
      .i_load_channel      (i_load_channel),
      .i_load_inject       (1'b0),
      .i_load_inject_word  ('0),
      .o_load_pending      (load_pending),
      .o_load_result_valid (load_result_valid),
      .o_load_result       (load_result),
      .i_chan_state        (i_chan_state),
      .i_code_busy         (i_code_busy),
      .o_load_busy         (load_busy),
      .o_cw_valid          (cw_valid),
      .i_cw_ready          (i_cw_ready),
      .o_cw_addr           (cw_addr),
      .o_cw_data           (cw_data),
      .o_cw_corrupt        (cw_corrupt),
      .i_reload_req        (i_reload_req),
      .o_reload_done       (reload_done),
      .o_reload_slot       (reload_slot),
      .o_reload_ok         (reload_ok),
      .o_ev_valid          (ev_valid),
      .i_ev_ready          (i_ev_ready),
      .o_ev                (ev),
      .o_flag_done         (flag_done),
      .o_flag_failed       (flag_failed),
      .o_flag_reload_failed(flag_reload_failed),
      .o_err_read          (err_read),
      .o_err_refused       (err_refused),
      .o_m_arvalid         (m_arvalid),
      .i_m_arready         (i_m_arready),
      .o_m_arid            (m_arid),
      .o_m_araddr          (m_araddr),
      .o_m_arlen           (m_arlen),
      .o_m_arsize          (m_arsize),
      .o_m_arburst         (m_arburst),
      .o_m_arcache         (m_arcache),
      .o_m_arprot          (m_arprot),
      .i_m_rvalid          (i_m_rvalid),
      .o_m_rready          (m_rready),
      .i_m_rid             (i_m_rid),
      .i_m_rdata           ('0),
      .i_m_rresp           (i_m_rresp),
      .i_m_rlast           (i_m_rlast)
  );

  // READ SLAVE
  // The slave returns the beats of each accepted burst in order, with rlast on the last one.
  localparam int unsigned BURSTS = 2;

  logic [BURSTS-1:0][8:0] beats_left_r;
  logic [       1:0]      bursts_r;
  logic                   address_taken;
  logic                   beat_taken;
  logic                   burst_ends;

  assign address_taken = m_arvalid && i_m_arready;
  assign beat_taken    = i_m_rvalid && m_rready;
  assign burst_ends    = beat_taken && (beats_left_r[0] == 9'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_left_r <= '0;
      bursts_r     <= '0;
    end else begin
      logic [BURSTS-1:0][8:0] beats;
      logic [       1:0]      bursts;
      beats  = beats_left_r;
      bursts = bursts_r;
      if (beat_taken) begin
        beats[0] = beats[0] - 9'd1;
      end
      if (burst_ends) begin
        beats[0] = beats[1];
        beats[1] = '0;
        bursts   = bursts - 2'd1;
      end
      if (address_taken && (bursts < 2'(BURSTS))) begin
        beats[bursts[0]] = 9'(m_arlen) + 9'd1;
        bursts           = bursts + 2'd1;
      end
      beats_left_r <= beats;
      bursts_r     <= bursts;
    end
  end

  // OWNERSHIP AT THE CHECK
  // A channel's load busy flag rises at the check of a host load and at the start of a reload.
  // The harness keeps what the channel looked like in that cycle.
  logic [CHANNELS-1:0] busy_prev_r;
  logic [CHANNELS-1:0] taken_in_use_r;
  logic [CHANNELS-1:0] taken_by_host_r;
  logic [CHANNELS-1:0] taken_in_use;
  logic [CHANNELS-1:0] taken_by_host;
  logic                write_owned;
  logic                host_write_free;
  logic                host_write;

  always_comb begin
    for (int c = 0; c < int'(CHANNELS); c++) begin
      taken_in_use[c]  = taken_in_use_r[c];
      taken_by_host[c] = taken_by_host_r[c];
      if (load_busy[c] && !busy_prev_r[c]) begin
        taken_in_use[c]  = i_code_busy[c] || (i_chan_state[c] != ST_IDLE);
        taken_by_host[c] = !u_dut.is_reload_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_prev_r     <= '0;
      taken_in_use_r  <= '0;
      taken_by_host_r <= '0;
    end else begin
      busy_prev_r     <= load_busy;
      taken_in_use_r  <= taken_in_use;
      taken_by_host_r <= taken_by_host;
    end
  end

  // CODE MEMORY WRITES
  always_comb begin
    write_owned     = 1'b1;
    host_write_free = 1'b1;
    host_write      = 1'b0;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      int unsigned channel;
      channel = lane * LANE_CHANNELS + 32'(cw_addr[lane].slot);
      if (cw_valid[lane] && i_cw_ready[lane]) begin
        if ((32'(cw_addr[lane].slot) >= LANE_CHANNELS) || !load_busy[channel]) begin
          write_owned = 1'b0;
        end else if (taken_by_host[channel]) begin
          host_write = 1'b1;
          if (taken_in_use[channel]) begin
            host_write_free = 1'b0;
          end
        end
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  // verilator lint_off PROCASSINIT
  logic started_r = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
  m_one_load :
  assume property (@(posedge i_clk) !i_load_start || !load_pending);
  m_beats_owed :
  assume property (@(posedge i_clk) !i_m_rvalid || bursts_r != '0);
  m_last_beat :
  assume property (@(posedge i_clk) !i_m_rvalid || i_m_rlast == (beats_left_r[0] == 9'd1));

  a_bursts_bounded :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !address_taken || bursts_r < 2'(BURSTS) || burst_ends);

  a_write_owned :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || write_owned);
  a_host_write_free :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || host_write_free);
  a_one_owner :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || (load_busy & (load_busy - 1'b1)) == '0);

  c_host_write :
  cover property (@(posedge i_clk) started_r && i_rst_n && host_write);
`else
  a_bursts_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) address_taken |-> bursts_r < 2'(BURSTS) || burst_ends);
  a_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_owned);
  a_host_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_write_free);
  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(load_busy));
`endif

endmodule
