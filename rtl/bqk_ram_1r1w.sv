// One-read one-write RAM wrapper, flops or register-file macro tiles.
module bqk_ram_1r1w #(
    parameter int unsigned WIDTH         = 32,
    parameter int unsigned DEPTH         = 8,
    // With ADDRESS_STAGE set, the addresses and enables are registered beside
    // the array. They are then given one cycle ahead of the write data, and
    // the read data follows the read address by two cycles.
    parameter bit          ADDRESS_STAGE = 1'b0,
    parameter int unsigned ADDR_W        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // BUILD CHOICE
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = (WIDTH * DEPTH) <= FLOP_MAX_BITS;

  // Macro shapes of the PDK: 32x46, 64x64 and 128x64 words by bits
  localparam int unsigned MACRO_WORDS = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_BITS = (MACRO_WORDS == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_BITS;

  // Columns of a row that share one copy of the staged address and enables
  localparam int unsigned GROUP_COLUMNS = 8;
  localparam int unsigned GROUPS = (COLUMNS + GROUP_COLUMNS - 1) / GROUP_COLUMNS;

  if (USE_FLOPS) begin : g_flops

    // ADDRESS STAGE
    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic              rd_en;
    logic [ADDR_W-1:0] rd_addr;

    if (ADDRESS_STAGE) begin : g_stage
      logic              wr_en_r;
      logic [ADDR_W-1:0] wr_addr_r;
      logic              rd_en_r;
      logic [ADDR_W-1:0] rd_addr_r;

      always_ff @(posedge i_clk) begin
        wr_en_r   <= i_wr_en;
        wr_addr_r <= i_wr_addr;
        rd_en_r   <= i_rd_en;
        rd_addr_r <= i_rd_addr;
      end

      assign wr_en   = wr_en_r;
      assign wr_addr = wr_addr_r;
      assign rd_en   = rd_en_r;
      assign rd_addr = rd_addr_r;
    end else begin : g_direct
      assign wr_en   = i_wr_en;
      assign wr_addr = i_wr_addr;
      assign rd_en   = i_rd_en;
      assign rd_addr = i_rd_addr;
    end

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (wr_en) begin
        mem[wr_addr] <= i_wr_data;
      end
    end

    // An address past DEPTH reads zero, so the netlist agrees with simulation
    always_ff @(posedge i_clk) begin
      if (rd_en) begin
        rd_data_r <= (int'(rd_addr) < DEPTH) ? mem[rd_addr] : '0;
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macros

    // MACRO TILES
    logic [PADDED_W-1:0] wr_data_padded;
    logic [ROWS-1:0][PADDED_W-1:0] rd_data_row;
    // The pad bits of the last column are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDED_W-1:0] rd_data_padded;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MACRO_ADDR_W-1:0] wr_word;
    logic [MACRO_ADDR_W-1:0] rd_word;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;

    assign wr_data_padded = PADDED_W'(i_wr_data);

    if (ROWS > 1) begin : g_row_split
      assign wr_word = i_wr_addr[MACRO_ADDR_W-1:0];
      assign rd_word = i_rd_addr[MACRO_ADDR_W-1:0];
      assign wr_row  = ROW_W'(i_wr_addr >> MACRO_ADDR_W);
      assign rd_row  = ROW_W'(i_rd_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign wr_word = MACRO_ADDR_W'(i_wr_addr);
      assign rd_word = MACRO_ADDR_W'(i_rd_addr);
      assign wr_row  = '0;
      assign rd_row  = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        localparam int unsigned FIRST = group * GROUP_COLUMNS;
        localparam int unsigned LAST = (FIRST + GROUP_COLUMNS < COLUMNS) ?
            FIRST + GROUP_COLUMNS - 1 : COLUMNS - 1;

        logic                    wr_en_group;
        logic                    rd_en_group;
        logic [MACRO_ADDR_W-1:0] wr_word_group;
        logic [MACRO_ADDR_W-1:0] rd_word_group;

        // Each group keeps its own copy of these registers, so that no
        // address or enable net drives more than GROUP_COLUMNS macros. The
        // keep attribute stops synthesis from joining the equal copies.
        // They are not reset, because the enables follow the caller's own,
        // which are low during reset.
        if (ADDRESS_STAGE) begin : g_stage
          (* keep *)logic                    wr_en_r;
          (* keep *)logic                    rd_en_r;
          (* keep *)logic [MACRO_ADDR_W-1:0] wr_word_r;
          (* keep *)logic [MACRO_ADDR_W-1:0] rd_word_r;

          always_ff @(posedge i_clk) begin
            wr_en_r   <= i_wr_en && (wr_row == ROW_W'(row));
            rd_en_r   <= i_rd_en && (rd_row == ROW_W'(row));
            wr_word_r <= wr_word;
            rd_word_r <= rd_word;
          end

          assign wr_en_group   = wr_en_r;
          assign rd_en_group   = rd_en_r;
          assign wr_word_group = wr_word_r;
          assign rd_word_group = rd_word_r;
        end else begin : g_direct
          assign wr_en_group   = i_wr_en && (wr_row == ROW_W'(row));
          assign rd_en_group   = i_rd_en && (rd_row == ROW_W'(row));
          assign wr_word_group = wr_word;
          assign rd_word_group = rd_word;
        end

        for (genvar column = FIRST; column <= LAST; column++) begin : g_column
          if (MACRO_WORDS == 32) begin : g_32x46
`ifdef SYNTHESIS
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .ren_in   (rd_en_group),
                .raddr_in (rd_word_group),
                .rdata_out(rd_data_row[row][column*MACRO_BITS+:MACRO_BITS]),
                .wclk     (i_clk),
                .wen_in   (wr_en_group),
                .waddr_in (wr_word_group),
                .wdata_in (wr_data_padded[column*MACRO_BITS+:MACRO_BITS]),
                .wmask_in ({MACRO_BITS{1'b1}})
            );
`else
            bqk_rf_macro_model #(
                .WORDS(32),
                .BITS (46)
            ) u_macro (
                .rclk     (i_clk),
                .ren_in   (rd_en_group),
                .raddr_in (rd_word_group),
                .rdata_out(rd_data_row[row][column*MACRO_BITS+:MACRO_BITS]),
                .wclk     (i_clk),
                .wen_in   (wr_en_group),
                .waddr_in (wr_word_group),
                .wdata_in (wr_data_padded[column*MACRO_BITS+:MACRO_BITS]),
                .wmask_in ({MACRO_BITS{1'b1}})
            );
`endif
          end else if (MACRO_WORDS == 64) begin : g_64x64
`ifdef SYNTHESIS
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (rd_en_group),
                .raddr_in (rd_word_group),
                .rdata_out(rd_data_row[row][column*MACRO_BITS+:MACRO_BITS]),
                .wclk     (i_clk),
                .wen_in   (wr_en_group),
                .waddr_in (wr_word_group),
                .wdata_in (wr_data_padded[column*MACRO_BITS+:MACRO_BITS]),
                .wmask_in ({MACRO_BITS{1'b1}})
            );
`else
            bqk_rf_macro_model #(
                .WORDS(64),
                .BITS (64)
            ) u_macro (
                .rclk     (i_clk),
                .ren_in   (rd_en_group),
                .raddr_in (rd_word_group),
                .rdata_out(rd_data_row[row][column*MACRO_BITS+:MACRO_BITS]),
                .wclk     (i_clk),
                .wen_in   (wr_en_group),
                .waddr_in (wr_word_group),
                .wdata_in (wr_data_padded[column*MACRO_BITS+:MACRO_BITS]),
                .wmask_in ({MACRO_BITS{1'b1}})
            );
`endif
          end else begin : g_128x64
`ifdef SYNTHESIS
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (rd_en_group),
                .raddr_in (rd_word_group),
                .rdata_out(rd_data_row[row][column*MACRO_BITS+:MACRO_BITS]),
                .wclk     (i_clk),
                .wen_in   (wr_en_group),
                .waddr_in (wr_word_group),
                .wdata_in (wr_data_padded[column*MACRO_BITS+:MACRO_BITS]),
                .wmask_in ({MACRO_BITS{1'b1}})
            );
`else
            bqk_rf_macro_model #(
                .WORDS(128),
                .BITS (64)
            ) u_macro (
                .rclk     (i_clk),
                .ren_in   (rd_en_group),
                .raddr_in (rd_word_group),
                .rdata_out(rd_data_row[row][column*MACRO_BITS+:MACRO_BITS]),
                .wclk     (i_clk),
                .wen_in   (wr_en_group),
                .waddr_in (wr_word_group),
                .wdata_in (wr_data_padded[column*MACRO_BITS+:MACRO_BITS]),
                .wmask_in ({MACRO_BITS{1'b1}})
            );
`endif
          end
        end
      end
    end

    if (ROWS > 1) begin : g_row_select
      logic             rd_en_issue;
      logic [ROW_W-1:0] rd_row_issue;
      logic [ROW_W-1:0] rd_row_r;

      if (ADDRESS_STAGE) begin : g_stage
        logic             rd_en_stage_r;
        logic [ROW_W-1:0] rd_row_stage_r;

        always_ff @(posedge i_clk) begin
          rd_en_stage_r  <= i_rd_en;
          rd_row_stage_r <= rd_row;
        end

        assign rd_en_issue  = rd_en_stage_r;
        assign rd_row_issue = rd_row_stage_r;
      end else begin : g_direct
        assign rd_en_issue  = i_rd_en;
        assign rd_row_issue = rd_row;
      end

      // Row select follows the read by one cycle, like the macro output
      always_ff @(posedge i_clk) begin
        if (rd_en_issue) begin
          rd_row_r <= rd_row_issue;
        end
      end

      assign rd_data_padded = rd_data_row[rd_row_r];

    end else begin : g_row_direct
      assign rd_data_padded = rd_data_row[0];
    end

    assign o_rd_data = rd_data_padded[WIDTH-1:0];

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("bqk_ram_1r1w: DEPTH must be at least 2");
  end

  // Read data of an address written at the same edge is undefined
  assert property (@(posedge i_clk)
      (i_wr_en === 1'b1 && i_rd_en === 1'b1) |-> (i_wr_addr != i_rd_addr))
  else $error("bqk_ram_1r1w: read and write of one address at one edge");

  assert property (@(posedge i_clk) (i_wr_en === 1'b1) |-> (int'(i_wr_addr) < DEPTH))
  else $error("bqk_ram_1r1w: write address out of range");

  assert property (@(posedge i_clk) (i_rd_en === 1'b1) |-> (int'(i_rd_addr) < DEPTH))
  else $error("bqk_ram_1r1w: read address out of range");
`endif

endmodule
