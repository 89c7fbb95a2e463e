// Replica builder testbench with a code memory that grants at random and answers in order after a random delay.
module tb_replica
  import mls_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 1024,
    parameter int unsigned CHANNELS   = 32,
    parameter int unsigned CODE_CHIPS = 1023
);

  localparam int unsigned LANE_CHANNELS = CHANNELS / 2;
  localparam int unsigned MAX_WORDS = 512;
  localparam int unsigned TIMEOUT_CYCLES = 200000;

  logic                      clk;
  logic                      rst_n;
  glb_cfg_t                  glb_cfg;
  chan_cfg_t                 chan_cfg  [CHANNELS];
  logic                      start;
  acq_job_t                  job;
  logic                      abort;
  logic       [CHANNELS-1:0] load_busy;
  logic                      busy;
  logic                      done;
  logic                      cr_valid;
  logic                      cr_ready;
  logic                      cr_lane;
  code_addr_t                cr_addr;
  logic                      cr_rvalid;
  code_word_t                cr_rdata;
  logic                      wr_valid;
  logic       [ POINT_W-1:0] wr_addr;
  logic       [        15:0] wr_data;

  mls_replica #(
      .FFT_POINTS(FFT_POINTS),
      .CHANNELS  (CHANNELS),
      .CODE_CHIPS(CODE_CHIPS)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_glb_cfg  (glb_cfg),
      .i_chan_cfg (chan_cfg),
      .i_start    (start),
      .i_job      (job),
      .i_abort    (abort),
      .i_load_busy(load_busy),
      .o_busy     (busy),
      .o_done     (done),
      .o_cr_valid (cr_valid),
      .i_cr_ready (cr_ready),
      .o_cr_lane  (cr_lane),
      .o_cr_addr  (cr_addr),
      .i_cr_rvalid(cr_rvalid),
      .i_cr_rdata (cr_rdata),
      .o_wr_valid (wr_valid),
      .o_wr_addr  (wr_addr),
      .o_wr_data  (wr_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // CODE MEMORY
  logic       [31:0] code_words    [MAX_WORDS];
  int                grant_percent;
  int                max_latency;
  int                code_channel;
  longint            cycle;
  longint            due_q         [        2] [$];
  code_word_t        data_q        [        2] [$];
  longint            last_due      [        2];
  int                errors;
  int                requests;

  function automatic int channel_of(input logic lane, input logic [SLOT_W-1:0] slot);
    return int'(lane) * LANE_CHANNELS + int'(slot);
  endfunction

  // The top selects the response by the lane of the current request, so do the same here.
  always_comb begin
    cr_rvalid = (due_q[cr_lane].size() != 0) && (due_q[cr_lane][0] == cycle);
    cr_rdata  = cr_rvalid ? data_q[cr_lane][0] : '{pilot: 32'hDEAD_BEEF, data: 32'hDEAD_BEEF};
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      cr_ready <= 1'b0;
    end else begin
      cr_ready <= ($urandom_range(99) < grant_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        if ((due_q[lane].size() != 0) && (due_q[lane][0] == cycle) && (cr_lane != 1'(lane))) begin
          $fwrite(out_fd, "E response on lane %0d lost, the lane select moved\n", lane);
          errors++;
          void'(due_q[lane].pop_front());
          void'(data_q[lane].pop_front());
        end
      end
      if (cr_rvalid) begin
        void'(due_q[cr_lane].pop_front());
        void'(data_q[cr_lane].pop_front());
      end
      if (cr_valid && cr_ready) begin
        int         channel;
        longint     due;
        code_word_t word;
        channel = channel_of(cr_lane, cr_addr.slot);
        due     = cycle + 1 + longint'($urandom_range(max_latency - 1));
        if (due <= last_due[cr_lane]) due = last_due[cr_lane] + 1;
        last_due[cr_lane] = due;
        word.data = $urandom();
        if (channel == code_channel) begin
          word.pilot = code_words[cr_addr.word];
          requests++;
        end else begin
          word.pilot = ~code_words[cr_addr.word];
        end
        if (load_busy[channel]) begin
          $fwrite(out_fd, "E code read of channel %0d while its load is busy\n", channel);
          errors++;
        end
        due_q[cr_lane].push_back(due);
        data_q[cr_lane].push_back(word);
      end
    end
  end

  // WRITE RECORD
  int out_fd;
  int recording;
  int writes;

  always @(posedge clk) begin
    if (rst_n && wr_valid) begin
      if (recording == 1) begin
        $fwrite(out_fd, "P %0d %0d\n", wr_addr, wr_data);
        writes++;
      end else if (recording == 0) begin
        $fwrite(out_fd, "E write to point %0d outside a job\n", wr_addr);
        errors++;
      end
    end
    if (rst_n && done && (recording == 0)) begin
      $fwrite(out_fd, "E done outside a job\n");
      errors++;
    end
  end

  task automatic set_job(input int channel, input logic [1:0] signal_type);
    logic [31:0] value;
    logic [39:0] step;
    job = '0;
    job.id = 8'h5A;
    job.channel = chan_t'(channel);
    job.signal_type = acq_signal_e'(signal_type);
    if ($value$plusargs("rate=%h", value)) job.code_rate = value;
    if ($value$plusargs("dwell=%d", value)) job.dwell = value;
    if ($value$plusargs("step=%h", step)) job.step = step;
    if ($value$plusargs("cl_chip=%d", value)) job.cl_chip = 20'(value);
  endtask

  initial begin
    string        code_file;
    string        out_file;
    int           channel;
    int           signal_type;
    int           busy_cycles;
    int           abort_first;
    int           start_cycle;
    logic  [31:0] value;
    logic  [32:0] mask;

    if (!$value$plusargs("code=%s", code_file)) $fatal(1, "no +code file");
    if (!$value$plusargs("out=%s", out_file)) $fatal(1, "no +out file");
    out_fd = $fopen(out_file, "w");
    if (out_fd == 0) $fatal(1, "cannot open %s", out_file);
    $readmemh(code_file, code_words);

    channel       = 0;
    signal_type   = 0;
    busy_cycles   = 0;
    abort_first   = 0;
    grant_percent = 27;
    max_latency   = 4;
    void'($value$plusargs("channel=%d", channel));
    void'($value$plusargs("signal=%d", signal_type));
    void'($value$plusargs("busy=%d", busy_cycles));
    void'($value$plusargs("abort=%d", abort_first));
    void'($value$plusargs("grant=%d", grant_percent));
    void'($value$plusargs("latency=%d", max_latency));
    mask = '0;
    void'($value$plusargs("mask=%h", mask));
    code_channel = channel;

    glb_cfg = '0;
    glb_cfg.tmboc_mask = mask;
    for (int c = 0; c < CHANNELS; c++) begin
      chan_cfg[c] = '0;
      chan_cfg[c].code_len = CHIP_W'(c + 3);
      chan_cfg[c].cm_taps = $urandom();
      chan_cfg[c].cm_init = $urandom();
      chan_cfg[c].cl_taps = $urandom();
      chan_cfg[c].cl_init = $urandom();
      chan_cfg[c].cl_len = 20'(c + 5);
    end
    if ($value$plusargs("code_len=%d", value)) chan_cfg[channel].code_len = CHIP_W'(value);
    if ($value$plusargs("cm_taps=%h", value)) chan_cfg[channel].cm_taps = value;
    if ($value$plusargs("cm_init=%h", value)) chan_cfg[channel].cm_init = value;
    if ($value$plusargs("cl_taps=%h", value)) chan_cfg[channel].cl_taps = value;
    if ($value$plusargs("cl_init=%h", value)) chan_cfg[channel].cl_init = value;
    if ($value$plusargs("cl_len=%d", value)) chan_cfg[channel].cl_len = 20'(value);

    cycle     = 0;
    errors    = 0;
    writes    = 0;
    requests  = 0;
    recording = 0;
    last_due  = '{0, 0};
    rst_n     = 1'b0;
    start     = 1'b0;
    abort     = 1'b0;
    load_busy = '0;
    job       = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Aborted pilot job on the channel in the other lane, so stale responses are in flight.
    if (abort_first != 0) begin
      int other;
      other = (channel + LANE_CHANNELS) % CHANNELS;
      set_job(other, 2'(signal_type));
      job.cl_chip = '0;
      chan_cfg[other].code_len = CHIP_W'(CODE_CHIPS);
      recording = 2;
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      repeat ($urandom_range(300, 40)) @(posedge clk);
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      @(posedge clk);
      recording = 0;
      repeat ($urandom_range(3)) @(posedge clk);
    end

    // Measured job.
    set_job(channel, 2'(signal_type));
    recording = 1;
    start <= 1'b1;
    for (int c = 0; c < CHANNELS; c++) load_busy[c] <= ($urandom_range(1) == 1);
    load_busy[channel] <= busy_cycles != 0;
    start_cycle = int'(cycle);
    @(posedge clk);
    start <= 1'b0;
    repeat (busy_cycles) @(posedge clk);
    load_busy <= '0;
    while (!done) begin
      @(posedge clk);
      if (int'(cycle) - start_cycle > TIMEOUT_CYCLES) begin
        $fwrite(out_fd, "E time-out\n");
        errors++;
        break;
      end
    end
    @(posedge clk);
    recording = 0;
    $fwrite(out_fd, "D %0d %0d %0d\n", int'(cycle) - start_cycle, writes, requests);
    repeat (8) @(posedge clk);
    if (busy) begin
      $fwrite(out_fd, "E still busy after done\n");
      errors++;
    end
    $fwrite(out_fd, "X %0d\n", errors);
    $fclose(out_fd);
    $finish;
  end

endmodule
