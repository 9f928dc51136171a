module tb_ram_sp;

  // CONFIGURATIONS
  // Width and depth of every instance. The flop form takes up to 4,096 bits.
  typedef struct packed {
    int width;
    int depth;
  } shape_t;

  localparam integer CONFIGS = 14;
  localparam shape_t SHAPES[CONFIGS] = '{
      '{8, 16},  // default parameters
      '{16, 256},  // exactly 4,096 bits
      '{12, 20},
      '{1, 64},
      '{8, 513},  // just above 4,096 bits
      '{64, 256},
      '{128, 256},
      '{200, 256},
      '{256, 600},
      '{512, 300},
      '{300, 64},
      '{20, 600},
      '{32, 1024},
      '{1, 5000}
  };

  localparam integer CYCLES = 4000;
  localparam integer MIN_COMPARES = 500;
  localparam integer MIN_READS = 200;  // reads of written words
  localparam integer MIN_PROOFS = 50;  // of each kind of cycle that must not write

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic start = 1'b0;
  logic [CONFIGS-1:0] done;
  int compares[CONFIGS];
  int reads[CONFIGS];
  int back_to_back[CONFIGS];
  int idle_proofs[CONFIGS];
  int read_proofs[CONFIGS];
  int mismatches[CONFIGS];

  `include "ez_cycle_watchdog.svh"

  for (genvar i = 0; i < CONFIGS; i++) begin : g_config
    tb_ram_sp_check #(
        .WIDTH   (SHAPES[i].width),
        .DEPTH   (SHAPES[i].depth),
        .DEFAULTS(i == 0),
        .CYCLES  (CYCLES)
    ) u_check (
        .clk         (clk),
        .start       (start),
        .done        (done[i]),
        .compares    (compares[i]),
        .reads       (reads[i]),
        .back_to_back(back_to_back[i]),
        .idle_proofs (idle_proofs[i]),
        .read_proofs (read_proofs[i]),
        .mismatches  (mismatches[i])
    );
  end

  // MAIN
  initial begin
    int errors;
    errors = 0;
    repeat (4) @(posedge clk);
    start <= 1'b1;
    arm("every configuration done", longint'(CYCLES) + 100);
    wait (&done);
    disarm();

    for (int i = 0; i < CONFIGS; i++) begin
      $write("ram_sp %0d x %0d: %0d compares, %0d reads of written words ", SHAPES[i].width,
             SHAPES[i].depth, compares[i], reads[i]);
      $display("(%0d back to back, %0d after an en=0 write, %0d after a read), %0d mismatches",
               back_to_back[i], idle_proofs[i], read_proofs[i], mismatches[i]);
      if (mismatches[i] != 0) errors++;
      else if (compares[i] < MIN_COMPARES || reads[i] < MIN_READS ||
               back_to_back[i] < MIN_PROOFS || idle_proofs[i] < MIN_PROOFS ||
               read_proofs[i] < MIN_PROOFS) begin
        $error("%0d x %0d: too few checks", SHAPES[i].width, SHAPES[i].depth);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d configurations wrong", errors);
    $finish;
  end

endmodule

module tb_ram_sp_check #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 16,
    parameter bit DEFAULTS = 1'b0,  // instance without parameter overrides
    parameter integer CYCLES = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   compares,
    output int   reads,
    output int   back_to_back,
    output int   idle_proofs,
    output int   read_proofs,
    output int   mismatches
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer CHUNKS = (WIDTH + 31) / 32;

  logic en = 1'b0;
  logic we = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic [WIDTH-1:0] rd_data;

  if (DEFAULTS) begin : g_default
    ez_ram_sp u_ram (
        .clk    (clk),
        .en     (en),
        .we     (we),
        .addr   (addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );
  end else begin : g_sized
    ez_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .en     (en),
        .we     (we),
        .addr   (addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );
  end

  // MODEL
  // A guard flag marks a written word that an en=0 write or a read has since offered other data,
  // so the next read of it proves that the cycle wrote nothing.
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit idle_guard[DEPTH];
  bit read_guard[DEPTH];

  logic [WIDTH-1:0] expect_word;
  logic [ADDR_W-1:0] expect_addr;
  bit check = 1'b0;
  bit wrote_last = 1'b0;
  logic [ADDR_W-1:0] last_addr = '0;

  // STIMULUS STATE
  int cycle = 0;
  logic [ADDR_W-1:0] focus = '0;  // last write address
  bit follow = 1'b0;  // next cycle reads follow_addr
  logic [ADDR_W-1:0] follow_addr = '0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [32*CHUNKS-1:0] wide;
    for (int i = 0; i < CHUNKS; i++) wide[32*i+:32] = $urandom;
    return wide[WIDTH-1:0];
  endfunction

  // Every eighth fresh address is the first or last word of a row of tiles, or the last word.
  function automatic logic [ADDR_W-1:0] fresh_address();
    int row_start, pick;
    if ($urandom_range(0, 7) != 0) return ADDR_W'($urandom_range(0, DEPTH - 1));
    row_start = 256 * $urandom_range(0, (DEPTH - 1) / 256);
    pick = $urandom_range(0, 2);
    case (pick)
      0: return ADDR_W'(row_start);
      1: return ADDR_W'(row_start == 0 ? DEPTH - 1 : row_start - 1);
      default: return ADDR_W'(DEPTH - 1);
    endcase
  endfunction

  function automatic logic [ADDR_W-1:0] biased_address();
    return $urandom_range(0, 1) != 0 ? focus : fresh_address();
  endfunction

  // Data that differs from the stored word wherever one is stored
  function automatic logic [WIDTH-1:0] other_word(input logic [ADDR_W-1:0] address);
    return written[address] ? ~model[address] : random_word();
  endfunction

  always @(posedge clk) begin
    logic next_en, next_we;
    logic [ADDR_W-1:0] next_addr;
    logic [WIDTH-1:0] next_data;
    int pick;

    // READ DATA
    if (check) begin
      compares++;
      if (rd_data !== expect_word) begin
        if (mismatches < 8)
          $error(
              "%0d x %0d: read %h at %0d, expected %h",
              WIDTH,
              DEPTH,
              rd_data,
              expect_addr,
              expect_word
          );
        mismatches++;
      end
    end

    // MODEL OF THE CYCLE TAKEN
    if (en && we) begin
      model[addr] = wr_data;
      written[addr] = 1'b1;
      idle_guard[addr] = 1'b0;
      read_guard[addr] = 1'b0;
    end else if (en) begin
      expect_word = model[addr];
      expect_addr = addr;
      check = written[addr];
      if (written[addr]) begin
        reads++;
        if (wrote_last && addr == last_addr) back_to_back++;
        if (idle_guard[addr]) idle_proofs++;
        if (read_guard[addr]) read_proofs++;
        idle_guard[addr] = 1'b0;
        read_guard[addr] = wr_data != model[addr];
      end
    end else if (we && written[addr] && wr_data != model[addr]) begin
      idle_guard[addr] = 1'b1;
    end
    wrote_last = en && we;
    last_addr = addr;

    // NEXT CYCLE
    next_en = 1'b0;
    next_we = 1'b0;
    next_addr = fresh_address();
    next_data = random_word();
    if (start && cycle < CYCLES) begin
      pick = $urandom_range(0, 99);
      if (follow) begin
        next_en   = 1'b1;
        next_addr = follow_addr;
        next_data = other_word(next_addr);
        follow    = 1'b0;
      end else if (pick < 35) begin
        next_en   = 1'b1;
        next_we   = 1'b1;
        next_addr = biased_address();
        focus     = next_addr;
      end else if (pick < 70) begin
        next_en   = 1'b1;
        next_addr = biased_address();
        next_data = other_word(next_addr);
      end else if (pick < 85) begin
        next_we   = 1'b1;
        next_addr = biased_address();
        next_data = other_word(next_addr);
      end

      // Reads back the same word after a write, an en=0 write or a read
      if (next_en && next_we) follow = $urandom_range(0, 9) < 3;
      else if (next_en) follow = written[next_addr] && $urandom_range(0, 9) < 3;
      else if (next_we) follow = written[next_addr] && $urandom_range(0, 1) == 0;
      follow_addr = next_addr;
    end
    if (start) cycle++;
    done <= cycle > CYCLES + 2;

    en <= next_en;
    we <= next_we;
    addr <= next_addr;
    wr_data <= next_data;
  end

endmodule
