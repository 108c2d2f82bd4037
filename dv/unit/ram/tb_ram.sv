// ============================================================================
// tb_ram.sv : one-read one-write RAM wrapper unit testbench
// ============================================================================

module tb_ram;

  localparam int NUM_RAMS     = 8;
  localparam int MAX_WIDTH    = 256;
  localparam int RUN_CYCLES   = 20000;
  localparam int ERROR_PRINTS = 40;

  // Sizes under, at and over the 4,096-bit macro threshold
  localparam int DEPTHS [NUM_RAMS] = '{16, 40, 64, 128, 256, 512, 256, 256};
  localparam int WIDTHS [NUM_RAMS] = '{8, 24, 64, 64, 52, 20, 84, 200};

  typedef enum int {
    MODE_IDLE,
    MODE_RANDOM,
    MODE_COLLIDE,
    MODE_SAME_WORD
  } mode_e;

  // --------------------------------------------------------------------------
  // Clock and run control
  // --------------------------------------------------------------------------
  logic  clk = 1'b0;
  logic  rst_n;
  int    cyc;
  int    errors;
  string test_name;
  mode_e mode = MODE_IDLE;

  always #1 clk = ~clk;

  always @(posedge clk) cyc++;

  function automatic void fail(input string text);
    errors++;
    if (errors <= ERROR_PRINTS) begin
      $error("[%0d] %s", cyc, text);
    end
  endfunction

  `include "gsw_unit_verdict.svh"

  function automatic logic [MAX_WIDTH-1:0] random_word();
    logic [MAX_WIDTH-1:0] word;
    for (int part = 0; part < MAX_WIDTH / 32; part++) begin
      word[part*32+:32] = $urandom;
    end
    return word;
  endfunction

  // ==========================================================================
  // One wrapper instance per size, each with its own reference array
  // ==========================================================================
  for (genvar ram = 0; ram < NUM_RAMS; ram++) begin : g_ram
    localparam int DEPTH  = DEPTHS[ram];
    localparam int WIDTH  = WIDTHS[ram];
    localparam int ADDR_W = $clog2(DEPTH);

    logic              wr_en = 1'b0;
    logic [ADDR_W-1:0] wr_addr = '0;
    logic [WIDTH-1:0]  wr_data = '0;
    logic              rd_en = 1'b0;
    logic [ADDR_W-1:0] rd_addr = '0;
    logic [WIDTH-1:0]  rd_data;

    gsw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_ram (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
    );

    // Reference
    logic [WIDTH-1:0] model [DEPTH];
    bit               known [DEPTH];
    logic [WIDTH-1:0] want;
    bit               want_check;
    int               want_addr;

    // Coverage of the cases that matter
    int reads_checked;
    int same_cycle;
    int rewrites;
    int read_after_write;
    int prev_wr_addr = -1;
    int burst_addr;
    int burst_left;
    int old_burst_addr;
    int hot [4];

    function automatic int random_addr();
      return $urandom_range(DEPTH - 1);
    endfunction

    function automatic void pick_hot();
      hot[0] = random_addr();
      hot[1] = hot[0] ^ 1;
      hot[2] = (hot[0] + DEPTH / 2) % DEPTH;
      hot[3] = hot[0] ^ (1 << $urandom_range(ADDR_W - 1));
      if (hot[3] >= DEPTH) hot[3] = hot[0];
    endfunction

    // Next inputs
    function automatic void pick(output bit wr, output int wa, output bit rd, output int ra);
      int choice = $urandom_range(99);
      wr = 1'b0;
      rd = 1'b0;
      wa = random_addr();
      ra = random_addr();
      case (mode)
        MODE_RANDOM: begin
          wr = $urandom_range(99) < 70;
          rd = $urandom_range(99) < 70;
        end

        MODE_COLLIDE: begin
          wr = $urandom_range(99) < 85;
          rd = $urandom_range(99) < 85;
          if (choice < 40) begin
            ra = wa;
          end else if (choice < 65) begin
            wa = hot[$urandom_range(3)];
            ra = hot[$urandom_range(3)];
          end else if (choice < 85 && prev_wr_addr >= 0) begin
            ra = prev_wr_addr;
          end
          if ($urandom_range(999) == 0) pick_hot();
        end

        MODE_SAME_WORD: begin
          if (burst_left == 0) begin
            old_burst_addr = burst_addr;
            burst_addr     = random_addr();
            burst_left     = 1 + $urandom_range(7);
          end
          burst_left--;
          wr = $urandom_range(99) < 90;
          wa = burst_addr;
          rd = $urandom_range(99) < 90;
          if (choice < 50) begin
            ra = burst_addr;
          end else if (choice < 75) begin
            ra = old_burst_addr;
          end
        end

        default: ;
      endcase
    endfunction

    initial begin
      pick_hot();
      burst_addr     = random_addr();
      old_burst_addr = burst_addr;
    end

    // Model and drive
    // The read sampled at this edge sees the word as it was before the write
    // sampled at the same edge, as the wrapper specifies.
    always @(posedge clk) begin
      bit                   next_wr;
      bit                   next_rd;
      int                   next_wa;
      int                   next_ra;
      logic [MAX_WIDTH-1:0] word;

      want_check <= 1'b0;
      if (rd_en) begin
        want_addr <= int'(rd_addr);
        if (known[rd_addr]) begin
          want       <= model[rd_addr];
          want_check <= 1'b1;
        end
        if (wr_en && wr_addr == rd_addr) same_cycle++;
        if (prev_wr_addr == int'(rd_addr)) read_after_write++;
      end
      if (wr_en) begin
        if (prev_wr_addr == int'(wr_addr)) rewrites++;
        model[wr_addr] = wr_data;
        known[wr_addr] = 1'b1;
      end
      prev_wr_addr = wr_en ? int'(wr_addr) : -1;

      pick(next_wr, next_wa, next_rd, next_ra);
      word = random_word();
      wr_en   <= next_wr;
      wr_addr <= ADDR_W'(next_wa);
      wr_data <= word[WIDTH-1:0];
      rd_en   <= next_rd;
      rd_addr <= ADDR_W'(next_ra);
    end

    // Check one cycle after the read
    always @(negedge clk) begin
      if (want_check) begin
        reads_checked++;
        if (rd_data !== want) begin
          fail($sformatf("RAM %0dx%0d: read of %0d returned %h, expected %h", DEPTH, WIDTH,
                         want_addr, rd_data, want));
        end
      end
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Each case must have been met often enough to count as covered
  `define RAM_REPORT(index) \
    $display("RAM %0dx%0d: %0d reads checked, %0d reads of the word written in the same cycle, %0d of the word written the cycle before, %0d back-to-back writes", \
             DEPTHS[index], WIDTHS[index], g_ram[index].reads_checked, g_ram[index].same_cycle, \
             g_ram[index].read_after_write, g_ram[index].rewrites); \
    if (g_ram[index].reads_checked < RUN_CYCLES / 4) fail($sformatf("RAM %0d: too few reads checked", index)); \
    if (test_name != "ram_random" && (g_ram[index].same_cycle < 100 || g_ram[index].rewrites < 100 || \
        g_ram[index].read_after_write < 100)) fail($sformatf("RAM %0d: too few colliding accesses", index));

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "ram_random";
    end

    // The caller holds the enables low before the first access
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    case (test_name)
      "ram_random":    mode = MODE_RANDOM;
      "ram_collide":   mode = MODE_COLLIDE;
      "ram_same_word": mode = MODE_SAME_WORD;
      default:         fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (RUN_CYCLES) @(posedge clk);
    mode = MODE_IDLE;
    repeat (4) @(posedge clk);

    `RAM_REPORT(0)
    `RAM_REPORT(1)
    `RAM_REPORT(2)
    `RAM_REPORT(3)
    `RAM_REPORT(4)
    `RAM_REPORT(5)
    `RAM_REPORT(6)
    `RAM_REPORT(7)

    report_verdict();
  end

endmodule
