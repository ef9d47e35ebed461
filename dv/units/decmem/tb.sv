// Partial-sum and decision-memory testbench driven by multi-bit leaf updates from the model.
module tb
  import cfec_pkg::*;
#(
    parameter int unsigned L = 2
);

  localparam int unsigned LANES = PE_PER_PATH;
  localparam int unsigned PATH_W = $clog2(L);
  localparam int unsigned CYCLE_LIMIT = 2_000_000;

  // ---------------------------------------------------------------------------
  // CLOCK AND RESET
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "TEST FAILED: no verdict after %0d cycles", CYCLE_LIMIT);
    end
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                       init;
  logic       [   LOG2_W-1:0] log2n;
  logic                       exec_step;
  logic                       exec_combine;
  logic       [   LOG2_W-1:0] exec_stage;
  logic       [          3:0] exec_row;
  logic                       exec_final;
  logic       [    LANES-1:0] beta         [L];
  logic                       upd_valid;
  logic       [   PATH_W-1:0] upd_parent   [L];
  leaf_bits_t                 upd_beta     [L];
  logic       [        L-1:0] upd_live;
  logic       [    IDX_W-1:0] upd_first;
  logic       [   LOG2_W-1:0] upd_log2size;
  logic                       upd_to_slot;
  logic                       upd_last;
  leaf_type_e                 upd_kind;
  logic       [        L-1:0] pc_bit;
  logic                       capture;
  logic       [DM_SLOT_W-1:0] dm_slot;
  logic       [DM_SLOT_W-1:0] rd_slot;
  logic       [   SLOT_W-1:0] rd_path;
  logic       [          3:0] rd_row;
  logic       [ DM_ROW_W-1:0] rd_data;

  cfec_psum #(
      .L(L)
  ) u_psum (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_init        (init),
      .i_log2n       (log2n),
      .i_exec_step   (exec_step),
      .i_exec_g      (exec_step),
      .i_exec_combine(exec_combine),
      .i_exec_stage  (exec_stage),
      .i_exec_row    (exec_row),
      .i_exec_final  (exec_final),
      .o_beta        (beta),
      .i_upd_valid   (upd_valid),
      .i_upd_parent  (upd_parent),
      .i_upd_beta    (upd_beta),
      .i_upd_live    (upd_live),
      .i_upd_first   (upd_first),
      .i_upd_log2size(upd_log2size),
      .i_upd_to_slot (upd_to_slot),
      .i_upd_last    (upd_last),
      .i_check       (capture)
  );

  cfec_decmem #(
      .L(L)
  ) u_decmem (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_init        (init),
      .i_dm_slot     (dm_slot),
      .i_upd_valid   (upd_valid),
      .i_upd_parent  (upd_parent),
      .i_upd_beta    (upd_beta),
      .i_upd_live    (upd_live),
      .i_upd_first   (upd_first),
      .i_upd_log2size(upd_log2size),
      .i_upd_last    (upd_last),
      .i_upd_kind    (upd_kind),
      .o_pc_bit      (pc_bit),
      .i_capture     (capture),
      .i_rd_slot     (rd_slot),
      .i_rd_path     (rd_path),
      .i_rd_row      (rd_row),
      .o_rd_data     (rd_data)
  );

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  int decodes = 0;
  int updates = 0;

  task automatic idle_inputs();
    init         = 1'b0;
    exec_step    = 1'b0;
    exec_combine = 1'b0;
    exec_stage   = '0;
    exec_row     = '0;
    exec_final   = 1'b0;
    upd_valid    = 1'b0;
    upd_first    = '0;
    upd_log2size = '0;
    upd_to_slot  = 1'b0;
    upd_last     = 1'b0;
    upd_kind     = LEAF_RATE0;
    upd_live     = '0;
    capture      = 1'b0;
    for (int path = 0; path < L; path++) begin
      upd_parent[path] = '0;
      upd_beta[path]   = '0;
    end
  endtask

  task automatic check_value(input string what, input logic [63:0] seen,
                             input logic [63:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $error("%s: %h, model %h", what, seen, expected);
    end
  endtask

  task automatic clock_event();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  // Random idle cycles between events vary the spacing of the row writes.
  task automatic random_gap();
    if ($urandom_range(3) == 0) begin
      repeat ($urandom_range(2, 1)) @(posedge clk);
      #1;
    end
  endtask

  task automatic read_line(input int fd, output string line);
    if ($fgets(line, fd) == 0) begin
      $fatal(1, "TEST FAILED: case file ends early");
    end
  endtask

  task automatic run_update(input int fd, input string line);
    int                   first;
    int                   size;
    int                   kind;
    int                   to_slot;
    int                   last;
    logic  [       L-1:0] live;
    logic  [PC_REG_W-1:0] expected_reg[L];
    string                slot_line;
    void'($sscanf(line, "update %d %d %d %d %d %h", first, size, kind, to_slot, last, live));
    upd_valid    = 1'b1;
    upd_first    = IDX_W'(first);
    upd_log2size = LOG2_W'(size);
    upd_kind     = leaf_type_e'(kind);
    upd_to_slot  = 1'(to_slot);
    upd_last     = 1'(last);
    upd_live     = live;
    for (int path = 0; path < L; path++) begin
      int                        slot;
      int                        parent;
      leaf_bits_t                leaf;
      logic       [PC_REG_W-1:0] reg_value;
      read_line(fd, slot_line);
      void'($sscanf(slot_line, "slot %d %d %h %h", slot, parent, leaf, reg_value));
      upd_parent[slot]   = PATH_W'(parent);
      upd_beta[slot]     = leaf;
      expected_reg[slot] = reg_value;
    end

    // a parity-check bit takes the value that the decision memory offers
    if (leaf_type_e'(kind) == LEAF_PC) begin
      for (int path = 0; path < L; path++) begin
        if (live[path]) begin
          check_value($sformatf("leaf %0d path %0d: PC bit", first, path), 64'(pc_bit[path]),
                      64'(upd_beta[path][0]));
        end
      end
    end

    clock_event();
    updates++;
    for (int path = 0; path < L; path++) begin
      if (live[path]) begin
        check_value($sformatf("leaf %0d path %0d: PC register", first, path),
                    64'(u_decmem.pc_r[path]), 64'(expected_reg[path]));
      end
    end
  endtask

  task automatic run_g(input int fd, input string line);
    int                stage;
    int                row;
    logic  [    L-1:0] live;
    logic  [LANES-1:0] expected  [L];
    string             lane_line;
    void'($sscanf(line, "g %d %d %h", stage, row, live));
    for (int path = 0; path < L; path++) begin
      int               slot;
      logic [LANES-1:0] value;
      read_line(fd, lane_line);
      void'($sscanf(lane_line, "lane %d %h", slot, value));
      expected[slot] = value;
    end
    exec_step  = 1'b1;
    exec_stage = LOG2_W'(stage);
    exec_row   = 4'(row);
    #1;
    for (int path = 0; path < L; path++) begin
      if (live[path]) begin
        check_value($sformatf("stage %0d row %0d path %0d: G operand", stage, row, path),
                    64'(beta[path]), 64'(expected[path]));
      end
    end
    clock_event();
  endtask

  task automatic run_row(input string line);
    int          slot;
    int          path;
    int          row;
    int          width;
    logic [63:0] expected;
    logic [63:0] mask;
    void'($sscanf(line, "row %d %d %d %d %h", slot, path, row, width, expected));
    rd_slot = DM_SLOT_W'(slot);
    rd_path = SLOT_W'(path);
    rd_row  = 4'(row);
    repeat (DM_RD_LAT) @(posedge clk);
    #1;
    mask = (width >= 64) ? '1 : ((64'd1 << width) - 1);
    check_value($sformatf("job slot %0d path %0d row %0d: u bits", slot, path, row), rd_data & mask,
                expected);
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    string file_name;
    string line;
    string word;
    int    fd;
    int    value;
    bit    finished;

    idle_inputs();
    log2n   = '0;
    dm_slot = '0;
    rd_slot = '0;
    rd_path = '0;
    rd_row  = '0;
    rst_n   = 1'b0;
    if (!$value$plusargs("cases=%s", file_name)) begin
      $fatal(1, "TEST FAILED: no +cases file");
    end
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      $fatal(1, "TEST FAILED: cannot open %s", file_name);
    end
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    clock_event();

    finished = 1'b0;
    while (!finished) begin
      read_line(fd, line);
      void'($sscanf(line, "%s", word));
      if (word == "param") begin
        void'($sscanf(line, "param L %d", value));
        if (value != int'(L)) $fatal(1, "TEST FAILED: cases were written for L = %0d", value);
      end else if (word == "decode") begin
        int size;
        int slot;
        void'($sscanf(line, "decode %d %d", size, slot));
        log2n   = LOG2_W'(size);
        dm_slot = DM_SLOT_W'(slot);
        init    = 1'b1;
        clock_event();
        random_gap();
      end else if (word == "update") begin
        run_update(fd, line);
        random_gap();
      end else if (word == "g") begin
        run_g(fd, line);
        random_gap();
      end else if (word == "combine") begin
        int stage;
        int final_combine;
        void'($sscanf(line, "combine %d %d", stage, final_combine));
        exec_combine = 1'b1;
        exec_stage   = LOG2_W'(stage);
        exec_final   = 1'(final_combine);
        clock_event();
        random_gap();
      end else if (word == "end") begin
        // the last row write lands one cycle after the last update
        clock_event();
        capture = 1'b1;
        decodes++;
        clock_event();
      end else if (word == "row") begin
        run_row(line);
      end else if (word == "done") begin
        finished = 1'b1;
      end else begin
        $fatal(1, "TEST FAILED: unknown line '%s'", line);
      end
    end
    $fclose(fd);

    repeat (4) @(posedge clk);
    if (errors != 0 || decodes == 0 || updates == 0 || checks == 0) begin
      $fatal(1, "TEST FAILED: %0d of %0d checks failed", errors, checks);
    end
    $display("TEST PASSED: %0d decodes, %0d updates, %0d checks", decodes, updates, checks);
    $finish;
  end

endmodule
