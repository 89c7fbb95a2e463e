// Register window of the verification unit.
module mls_verify_regs
  import mls_pkg::*;
  import mls_verify_pkg::*;
#(
    parameter int unsigned CHANNELS = 32
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  reg_req_t                  i_reg_req,
    output reg_rsp_t                  o_reg_rsp,
    output logic       [        15:0] o_start_lead,
    output reacq_cfg_t                o_reacq,
    output logic       [        31:0] o_if_l1,
    output logic       [        31:0] o_if_l2,
    input  logic       [  GROUPS-1:0] i_groups_busy,
    input  logic       [         1:0] i_queue_level,
    input  logic       [CHANNELS-1:0] i_req_pending,
    input  logic       [CHANNELS-1:0] i_req_handover,
    input  logic                      i_count_confirmed,
    input  logic                      i_count_rejected,
    input  logic       [         3:0] i_count_bad_dwells,
    input  logic                      i_count_skipped,
    input  logic                      i_count_served,
    input  logic       [CHANNELS-1:0] i_rerun_pending,
    input  logic       [         1:0] i_count_rerun,
    input  logic                      i_count_found,
    input  logic                      i_count_failed
);

  // OFFSETS
  localparam logic [11:0] OFS_START_LEAD = 12'h000;
  localparam logic [11:0] OFS_STATUS = 12'h004;
  localparam logic [11:0] OFS_REQ_PENDING = 12'h008;
  localparam logic [11:0] OFS_REQ_HANDOVER = 12'h00C;
  localparam logic [11:0] OFS_CONFIRMED = 12'h010;
  localparam logic [11:0] OFS_REJECTED = 12'h014;
  localparam logic [11:0] OFS_BAD_DWELLS = 12'h018;
  localparam logic [11:0] OFS_SKIPPED = 12'h01C;
  localparam logic [11:0] OFS_SERVED = 12'h020;
  localparam logic [11:0] OFS_RERUN_PENDING = 12'h024;
  localparam logic [11:0] OFS_RERUNS = 12'h028;
  localparam logic [11:0] OFS_REACQ_DWELL = 12'h02C;
  localparam logic [11:0] OFS_REACQ_STEP = 12'h030;
  localparam logic [11:0] OFS_REACQ_CTRL = 12'h034;
  localparam logic [11:0] OFS_REACQ_FOUND = 12'h038;
  localparam logic [11:0] OFS_REACQ_FAILED = 12'h03C;
  localparam logic [11:0] OFS_REACQ_DWELL_L2 = 12'h040;
  localparam logic [11:0] OFS_HO_IF_L1 = 12'h044;
  localparam logic [11:0] OFS_HO_IF_L2 = 12'h048;
  localparam logic [11:0] OFS_REACQ_DWELL_E1 = 12'h04C;

  // SETTINGS
  logic [15:0] start_lead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_lead_r <= 16'(START_LEAD_RESET);
    end else if (i_reg_req.valid && i_reg_req.write && (i_reg_req.addr == OFS_START_LEAD)) begin
      if (i_reg_req.wstrb[0]) begin
        start_lead_r[7:0] <= i_reg_req.wdata[7:0];
      end
      if (i_reg_req.wstrb[1]) begin
        start_lead_r[15:8] <= i_reg_req.wdata[15:8];
      end
    end
  end

  assign o_start_lead = start_lead_r;

  // REACQUISITION SETTINGS
  logic [31:0] reacq_dwell_r;
  logic [31:0] reacq_dwell_l2_r;
  logic [31:0] reacq_dwell_e1_r;
  logic [31:0] reacq_step_r;
  logic [15:0] reacq_ctrl_r;
  logic [31:0] if_l1_r;
  logic [31:0] if_l2_r;
  logic        write;

  assign write = i_reg_req.valid && i_reg_req.write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reacq_dwell_r <= 32'(REACQ_DWELL_RESET);
      reacq_dwell_l2_r <= 32'(REACQ_DWELL_L2_RESET);
      reacq_dwell_e1_r <= 32'(REACQ_DWELL_E1_RESET);
      reacq_step_r <= 32'(REACQ_STEP_RESET);
      reacq_ctrl_r <= {8'(REACQ_THR_RESET), 4'(REACQ_N_RESET), 4'(REACQ_M_RESET)};
      if_l1_r <= '0;
      if_l2_r <= '0;
    end else begin
      for (int lane = 0; lane < 4; lane++) begin
        if (write && i_reg_req.wstrb[lane] && (i_reg_req.addr == OFS_REACQ_DWELL)) begin
          reacq_dwell_r[8*lane+:8] <= i_reg_req.wdata[8*lane+:8];
        end
        if (write && i_reg_req.wstrb[lane] && (i_reg_req.addr == OFS_REACQ_DWELL_L2)) begin
          reacq_dwell_l2_r[8*lane+:8] <= i_reg_req.wdata[8*lane+:8];
        end
        if (write && i_reg_req.wstrb[lane] && (i_reg_req.addr == OFS_REACQ_DWELL_E1)) begin
          reacq_dwell_e1_r[8*lane+:8] <= i_reg_req.wdata[8*lane+:8];
        end
        if (write && i_reg_req.wstrb[lane] && (i_reg_req.addr == OFS_REACQ_STEP)) begin
          reacq_step_r[8*lane+:8] <= i_reg_req.wdata[8*lane+:8];
        end
        if (write && i_reg_req.wstrb[lane] && (i_reg_req.addr == OFS_HO_IF_L1)) begin
          if_l1_r[8*lane+:8] <= i_reg_req.wdata[8*lane+:8];
        end
        if (write && i_reg_req.wstrb[lane] && (i_reg_req.addr == OFS_HO_IF_L2)) begin
          if_l2_r[8*lane+:8] <= i_reg_req.wdata[8*lane+:8];
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (write && i_reg_req.wstrb[lane] && (i_reg_req.addr == OFS_REACQ_CTRL)) begin
          reacq_ctrl_r[8*lane+:8] <= i_reg_req.wdata[8*lane+:8];
        end
      end
    end
  end

  assign o_reacq.dwell     = reacq_dwell_r;
  assign o_reacq.dwell_l2  = reacq_dwell_l2_r;
  assign o_reacq.dwell_e1  = reacq_dwell_e1_r;
  assign o_reacq.step      = reacq_step_r;
  assign o_reacq.m         = reacq_ctrl_r[3:0];
  assign o_reacq.n         = reacq_ctrl_r[7:4];
  assign o_reacq.threshold = reacq_ctrl_r[15:8];
  assign o_if_l1           = if_l1_r;
  assign o_if_l2           = if_l2_r;

  // COUNTERS
  logic [31:0] confirmed_r;
  logic [31:0] rejected_r;
  logic [31:0] bad_dwells_r;
  logic [31:0] skipped_r;
  logic [31:0] served_r;
  logic [31:0] reruns_r;
  logic [31:0] found_r;
  logic [31:0] failed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      confirmed_r  <= '0;
      rejected_r   <= '0;
      bad_dwells_r <= '0;
      skipped_r    <= '0;
      served_r     <= '0;
      reruns_r     <= '0;
      found_r      <= '0;
      failed_r     <= '0;
    end else begin
      confirmed_r  <= confirmed_r + 32'(i_count_confirmed);
      rejected_r   <= rejected_r + 32'(i_count_rejected);
      bad_dwells_r <= bad_dwells_r + 32'(i_count_bad_dwells);
      skipped_r    <= skipped_r + 32'(i_count_skipped);
      served_r     <= served_r + 32'(i_count_served);
      reruns_r     <= reruns_r + 32'(i_count_rerun);
      found_r      <= found_r + 32'(i_count_found);
      failed_r     <= failed_r + 32'(i_count_failed);
    end
  end

  // READ MUX
  logic [31:0] rdata;
  logic        mapped;

  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    case (i_reg_req.addr)
      OFS_START_LEAD:     rdata = 32'(start_lead_r);
      OFS_STATUS:         rdata = {22'd0, i_queue_level, i_groups_busy};
      OFS_REQ_PENDING:    rdata = 32'(i_req_pending);
      OFS_REQ_HANDOVER:   rdata = 32'(i_req_handover);
      OFS_CONFIRMED:      rdata = confirmed_r;
      OFS_REJECTED:       rdata = rejected_r;
      OFS_BAD_DWELLS:     rdata = bad_dwells_r;
      OFS_SKIPPED:        rdata = skipped_r;
      OFS_SERVED:         rdata = served_r;
      OFS_RERUN_PENDING:  rdata = 32'(i_rerun_pending);
      OFS_RERUNS:         rdata = reruns_r;
      OFS_REACQ_DWELL:    rdata = reacq_dwell_r;
      OFS_REACQ_STEP:     rdata = reacq_step_r;
      OFS_REACQ_CTRL:     rdata = 32'(reacq_ctrl_r);
      OFS_REACQ_FOUND:    rdata = found_r;
      OFS_REACQ_FAILED:   rdata = failed_r;
      OFS_REACQ_DWELL_L2: rdata = reacq_dwell_l2_r;
      OFS_HO_IF_L1:       rdata = if_l1_r;
      OFS_HO_IF_L2:       rdata = if_l2_r;
      OFS_REACQ_DWELL_E1: rdata = reacq_dwell_e1_r;

      default: mapped = 1'b0;
    endcase
  end

  // RESPONSE
  reg_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r.ready <= i_reg_req.valid;
      rsp_r.error <= i_reg_req.valid && !mapped;
      rsp_r.rdata <= (i_reg_req.valid && !i_reg_req.write && mapped) ? rdata : '0;
    end
  end

  assign o_reg_rsp = rsp_r;

  logic unused_bits;
  assign unused_bits = ^{i_reg_req.wdata[31:16], i_reg_req.wstrb[3:2]};

`ifndef SYNTHESIS
  property p_one_response;
    @(posedge i_clk) disable iff (!i_rst_n) i_reg_req.valid |=> o_reg_rsp.ready;
  endproperty
  a_one_response :
  assert property (p_one_response);
`endif

endmodule
