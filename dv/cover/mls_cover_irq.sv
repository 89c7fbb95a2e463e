// Cover points of the interrupt sources and error bits.
module mls_cover_irq #(
    parameter int unsigned IRQ_BITS = 16,
    parameter int unsigned ERR_BITS = 8
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [IRQ_BITS-1:0] i_irq_set,
    input logic [ERR_BITS-1:0] i_err_set
);

  covergroup cg_sources @(posedge i_clk);
    cp_irq_0 : coverpoint i_irq_set[0] iff (i_rst_n) {bins set = {1};}
    cp_irq_1 : coverpoint i_irq_set[1] iff (i_rst_n) {bins set = {1};}
    cp_irq_2 : coverpoint i_irq_set[2] iff (i_rst_n) {bins set = {1};}
    cp_irq_3 : coverpoint i_irq_set[3] iff (i_rst_n) {bins set = {1};}
    cp_irq_4 : coverpoint i_irq_set[4] iff (i_rst_n) {bins set = {1};}
    cp_irq_5 : coverpoint i_irq_set[5] iff (i_rst_n) {bins set = {1};}
    cp_irq_6 : coverpoint i_irq_set[6] iff (i_rst_n) {bins set = {1};}
    cp_irq_7 : coverpoint i_irq_set[7] iff (i_rst_n) {bins set = {1};}
    cp_irq_8 : coverpoint i_irq_set[8] iff (i_rst_n) {bins set = {1};}
    cp_irq_9 : coverpoint i_irq_set[9] iff (i_rst_n) {bins set = {1};}
    cp_irq_10 : coverpoint i_irq_set[10] iff (i_rst_n) {bins set = {1};}
    cp_irq_11 : coverpoint i_irq_set[11] iff (i_rst_n) {bins set = {1};}
    cp_irq_12 : coverpoint i_irq_set[12] iff (i_rst_n) {bins set = {1};}
    cp_irq_13 : coverpoint i_irq_set[13] iff (i_rst_n) {bins set = {1};}
    cp_irq_14 : coverpoint i_irq_set[14] iff (i_rst_n) {bins set = {1};}
    cp_irq_15 : coverpoint i_irq_set[15] iff (i_rst_n) {bins set = {1};}
    cp_err_0 : coverpoint i_err_set[0] iff (i_rst_n) {bins set = {1};}
    cp_err_1 : coverpoint i_err_set[1] iff (i_rst_n) {bins set = {1};}
    cp_err_2 : coverpoint i_err_set[2] iff (i_rst_n) {bins set = {1};}
    cp_err_3 : coverpoint i_err_set[3] iff (i_rst_n) {bins set = {1};}
    cp_err_4 : coverpoint i_err_set[4] iff (i_rst_n) {bins set = {1};}
    cp_err_5 : coverpoint i_err_set[5] iff (i_rst_n) {bins set = {1};}
    cp_err_6 : coverpoint i_err_set[6] iff (i_rst_n) {bins set = {1};}
    cp_err_7 : coverpoint i_err_set[7] iff (i_rst_n) {bins set = {1};}
  endgroup

  cg_sources sources = new;

endmodule
