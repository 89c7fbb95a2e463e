// Front-end window of the register block: band settings, counters, histogram and fault flags.
module mls_regs_fe
  import mls_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // REGISTER ACCESS
    input  logic        i_acc_valid,
    input  logic        i_acc_write,
    input  logic [ 7:0] i_acc_addr,
    input  logic [31:0] i_acc_wdata,
    input  logic [ 3:0] i_acc_wstrb,
    output logic [31:0] o_acc_rdata,
    output logic        o_acc_error,

    // FRONT END
    input  logic    [          31:0] i_fe_sample_count[2],
    input  logic    [          31:0] i_fe_sat_count   [2],
    input  logic    [          31:0] i_fe_gap_count   [2],
    input  logic                     i_fe_down        [2],
    input  logic    [          31:0] i_slip_count     [2],
    input  stime_t                   i_gap_end        [2],
    output fe_cfg_t                  o_fe_cfg         [2],
    input  logic    [HIST_LEN_W-1:0] i_hist_data      [2],
    input  logic                     i_hist_ready     [2],
    input  logic    [           7:0] i_hist_missed    [2],
    input  stime_t                   i_hist_start     [2],
    input  logic    [          31:0] i_blanked_count  [2],

    // FAULT EVENTS
    output logic [1:0] o_slip_seen,
    output logic [1:0] o_down_rise
);

  // FRONT-END WINDOW OFFSETS
  localparam logic [5:0] FE_SAMPLES = 6'h00;
  localparam logic [5:0] FE_SATURATED = 6'h04;
  localparam logic [5:0] FE_GAPS = 6'h08;
  localparam logic [5:0] FE_SLIPS = 6'h0C;
  localparam logic [5:0] FE_GAP_END_LO = 6'h10;
  localparam logic [5:0] FE_GAP_END_HI = 6'h14;
  localparam logic [5:0] FE_FAULT = 6'h18;
  localparam logic [5:0] FE_BLANKED = 6'h1C;
  localparam logic [5:0] FE_HIST_LEN = 6'h20;
  localparam logic [5:0] FE_HIST_STATUS = 6'h24;
  localparam logic [5:0] FE_HIST_SEL = 6'h28;
  localparam logic [5:0] FE_HIST_DATA = 6'h2C;
  localparam logic [5:0] FE_HIST_START_LO = 6'h30;
  localparam logic [5:0] FE_HIST_START_HI = 6'h34;
  localparam logic [5:0] FE_BLANK_CTRL = 6'h38;
  localparam logic [5:0] FE_BLANK_HOLD = 6'h3C;

  logic           fe_wr;
  logic           fault_wr;
  logic    [31:0] fe_old;
  logic    [31:0] fe_word;
  logic           fe_word_unused;
  fe_cfg_t        fe_cfg_r       [2];
  fe_cfg_t        fe_cfg_nxt     [2];
  logic    [ 2:0] fault_r        [2];
  logic    [ 2:0] fault_clear    [2];
  logic    [31:0] gap_count_r    [2];
  logic    [31:0] slip_count_r   [2];
  logic           down_r         [2];
  logic    [ 1:0] gap_seen;
  logic    [ 1:0] slip_seen;
  logic    [ 1:0] down_rise;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] word;
    for (int b = 0; b < 4; b++) begin
      word[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return word;
  endfunction

  // READS
  always_comb begin
    o_acc_rdata = '0;
    o_acc_error = 1'b0;
    unique case (i_acc_addr[5:0])
      FE_SAMPLES: o_acc_rdata = i_fe_sample_count[i_acc_addr[6]];
      FE_SATURATED: o_acc_rdata = i_fe_sat_count[i_acc_addr[6]];
      FE_GAPS: o_acc_rdata = i_fe_gap_count[i_acc_addr[6]];
      FE_SLIPS: o_acc_rdata = i_slip_count[i_acc_addr[6]];
      FE_GAP_END_LO: o_acc_rdata = i_gap_end[i_acc_addr[6]][31:0];
      FE_GAP_END_HI: o_acc_rdata = i_gap_end[i_acc_addr[6]][63:32];
      FE_FAULT: o_acc_rdata = {29'd0, fault_r[i_acc_addr[6]]};
      FE_BLANKED: o_acc_rdata = i_blanked_count[i_acc_addr[6]];
      FE_HIST_STATUS: begin
        o_acc_rdata = {16'd0, i_hist_missed[i_acc_addr[6]], 7'd0, i_hist_ready[i_acc_addr[6]]};
      end
      FE_HIST_DATA: o_acc_rdata = 32'(i_hist_data[i_acc_addr[6]]);
      FE_HIST_START_LO: o_acc_rdata = i_hist_start[i_acc_addr[6]][31:0];
      FE_HIST_START_HI: o_acc_rdata = i_hist_start[i_acc_addr[6]][63:32];
      FE_HIST_LEN, FE_HIST_SEL, FE_BLANK_CTRL, FE_BLANK_HOLD: o_acc_rdata = fe_old;
      default: o_acc_error = 1'b1;
    endcase
    if (i_acc_addr[7]) begin
      o_acc_error = 1'b1;
    end
  end

  // FRONT-END SETTINGS
  assign fe_wr = i_acc_valid && i_acc_write && !i_acc_addr[7];

  always_comb begin
    fe_old = '0;
    unique case (i_acc_addr[5:0])
      FE_HIST_LEN:   fe_old[HIST_LEN_W-1:0] = fe_cfg_r[i_acc_addr[6]].hist_len;
      FE_HIST_SEL:   fe_old[HIST_SEL_W-1:0] = fe_cfg_r[i_acc_addr[6]].hist_sel;
      FE_BLANK_CTRL: begin
        fe_old[0]          = fe_cfg_r[i_acc_addr[6]].blank_enable;
        fe_old[8+:LEVEL_W] = fe_cfg_r[i_acc_addr[6]].blank_level;
      end
      FE_BLANK_HOLD: fe_old[BLANK_HOLD_W-1:0] = fe_cfg_r[i_acc_addr[6]].blank_hold;
      default:       fe_old = '0;
    endcase
  end

  // The conditioning samples its settings in the last frame cycle. A write in that same cycle
  // must already count for the sample delivered on that edge, so the next value is passed on.
  assign fe_word = merge(fe_old, i_acc_wdata, i_acc_wstrb);
  assign fe_word_unused = ^fe_word[31:24];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      fe_cfg_nxt[b]              = fe_cfg_r[b];
      fe_cfg_nxt[b].hist_restart = 1'b0;
      fe_cfg_nxt[b].hist_release = 1'b0;
      if (fe_wr && (i_acc_addr[6] == 1'(b))) begin
        unique case (i_acc_addr[5:0])
          FE_HIST_LEN: begin
            fe_cfg_nxt[b].hist_len     = fe_word[HIST_LEN_W-1:0];
            fe_cfg_nxt[b].hist_restart = 1'b1;
          end
          FE_HIST_STATUS: fe_cfg_nxt[b].hist_release = i_acc_wstrb[0] && i_acc_wdata[0];
          FE_HIST_SEL:    fe_cfg_nxt[b].hist_sel = fe_word[HIST_SEL_W-1:0];
          FE_BLANK_CTRL: begin
            fe_cfg_nxt[b].blank_enable = fe_word[0];
            fe_cfg_nxt[b].blank_level  = fe_word[8+:LEVEL_W];
          end
          FE_BLANK_HOLD:  fe_cfg_nxt[b].blank_hold = fe_word[BLANK_HOLD_W-1:0];
          default:        ;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fe_cfg_r[0] <= '0;
      fe_cfg_r[1] <= '0;
    end else begin
      fe_cfg_r[0] <= fe_cfg_nxt[0];
      fe_cfg_r[1] <= fe_cfg_nxt[1];
    end
  end

  assign o_fe_cfg = fe_cfg_nxt;

  // FAULT DETECTION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < 2; b++) begin
        gap_count_r[b]  <= '0;
        slip_count_r[b] <= '0;
        down_r[b]       <= 1'b0;
      end
    end else begin
      for (int b = 0; b < 2; b++) begin
        gap_count_r[b]  <= i_fe_gap_count[b];
        slip_count_r[b] <= i_slip_count[b];
        down_r[b]       <= i_fe_down[b];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      gap_seen[b]  = (i_fe_gap_count[b] != gap_count_r[b]);
      slip_seen[b] = (i_slip_count[b] != slip_count_r[b]);
      down_rise[b] = i_fe_down[b] && !down_r[b];
    end
  end

  // FAULT FLAGS
  assign fault_wr = fe_wr && (i_acc_addr[5:0] == FE_FAULT) && i_acc_wstrb[0];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      fault_clear[b] = (fault_wr && (i_acc_addr[6] == 1'(b))) ? i_acc_wdata[2:0] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_r[0] <= '0;
      fault_r[1] <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        fault_r[b] <= (fault_r[b] & ~fault_clear[b]) | {i_fe_down[b], slip_seen[b], gap_seen[b]};
      end
    end
  end

  assign o_slip_seen = slip_seen;
  assign o_down_rise = down_rise;

  // UNUSED INPUTS
  logic unused;
  assign unused = ^{
    fe_cfg_r[0].hist_restart,
    fe_cfg_r[0].hist_release,
    fe_cfg_r[1].hist_restart,
    fe_cfg_r[1].hist_release,
    fe_word_unused
  };

endmodule
