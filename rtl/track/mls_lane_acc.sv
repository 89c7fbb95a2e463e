// Twelve saturating arm accumulators of one slot.
module mls_lane_acc
  import mls_pkg::*;
  import mls_lane_pkg::*;
#(
    parameter int unsigned ACC_WIDTH = 28
) (
    input  logic        [  ACCS-1:0][ACC_STORE_W-1:0] i_acc,
    input  replica_t    [  ARMS-1:0]                  i_replica,
    input  logic signed [WIPE_W-1:0]                  i_wipe_i,
    input  logic signed [WIPE_W-1:0]                  i_wipe_q,
    input  logic                                      i_enable,
    output logic        [  ACCS-1:0][ACC_STORE_W-1:0] o_acc,
    output logic                                      o_saturated
);

  localparam int unsigned SUM_W = ACC_STORE_W + 1;
  localparam logic signed [SUM_W-1:0] ACC_MAX = SUM_W'((64'sd1 <<< (ACC_WIDTH - 1)) - 1);
  localparam logic signed [SUM_W-1:0] ACC_MIN = -SUM_W'(64'sd1 <<< (ACC_WIDTH - 1));

  // ACCUMULATE AND CLAMP, I AT ARM, Q AT ARM + 6
  always_comb begin
    logic signed [ SUM_W-1:0] term;
    logic signed [ SUM_W-1:0] sum;
    logic signed [WIPE_W-1:0] wipe;
    logic        [  ACCS-1:0] clamped;
    for (int k = 0; k < int'(ACCS); k++) begin
      wipe = (k < int'(ARMS)) ? i_wipe_i : i_wipe_q;
      if (!i_replica[k%ARMS].nonzero || !i_enable) begin
        term = '0;
      end else if (i_replica[k%ARMS].negative) begin
        term = -(SUM_W'(wipe) <<< i_replica[k%ARMS].doubled);
      end else begin
        term = SUM_W'(wipe) <<< i_replica[k%ARMS].doubled;
      end
      sum = $signed({i_acc[k][ACC_STORE_W-1], i_acc[k]}) + term;
      clamped[k] = 1'b0;
      if (sum > ACC_MAX) begin
        sum = ACC_MAX;
        clamped[k] = 1'b1;
      end else if (sum < ACC_MIN) begin
        sum = ACC_MIN;
        clamped[k] = 1'b1;
      end
      o_acc[k] = sum[ACC_STORE_W-1:0];
    end
    o_saturated = clamped != '0;
  end

endmodule
