// Unit test of the ASAP7 elm_ram_1p and elm_ram_2p with the macro simulation models: for flop
// shapes and for macro tilings in depth, width and both (including word counts that are not a
// multiple of the macro depth), random reads and writes against an array reference model, read
// data held until the next read, and old data on a same-address read and write of the 2-port
// RAM. Only written words are compared (content after start is unknown). Arrays marked
// ForceMacro are tested the same way, including shapes of at most 4,096 bits and shapes
// shallower than their macro. Every wrapper is checked to hold the number of macros that the
// best-area tiling of the platform's macro table needs (0 for a flop array); the expected
// counts are typed in from that table, and the macros are counted by a probe bound into each.
module tb_elm_ram_asap7;

  localparam int unsigned NumCycles = 20000;
  localparam int unsigned Num1p = 13;
  localparam int unsigned Words1p[Num1p] = '{
      48,
      512,
      4096,
      1000,
      64,
      64,
      128,
      128,
      256,
      64,
      16,
      64,
      16
  };
  localparam int unsigned Bits1p[Num1p] = '{72, 72, 2, 40, 100, 63, 24, 32, 16, 46, 8, 45, 102};
  localparam bit Force1p[Num1p] = '{0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1};
  // 48x72 flops; 9, 8 and 10 fakeram_512x8; 4 fakeram7_64x25; forced: 3 fakeram7_64x21,
  // 2 fakeram7_64x25, 1 fakeram7_128x64, 4 fakeram_64x20, 2 fakeram_32x46, 1 fakeram_64x20,
  // 2 fakeram_32x46 (the D-cache tag way), 3 fakeram_32x46 (the Management L2 TLB way).
  localparam int unsigned Macros1p[Num1p] = '{0, 9, 8, 10, 4, 3, 2, 1, 4, 2, 1, 2, 3};
  localparam int unsigned Num2p = 12;
  localparam int unsigned Words2p[Num2p] = '{40, 128, 80, 16, 64, 16, 16, 16, 16, 24, 24, 24};
  localparam int unsigned Bits2p[Num2p] = '{64, 92, 60, 20, 30, 135, 35, 64, 192, 135, 35, 64};
  localparam bit Force2p[Num2p] = '{0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1};
  // fakeregfile_32x46 tiles: 40x64 flops, then 8 and 6; forced: 1 and 2, then the ROB's banks
  // (payload, predictor state, result trace, address-pipe trace) in Management (16 rows: 3, 1,
  // 2, 5) and Application (24 rows: 3, 1, 2).
  localparam int unsigned Macros2p[Num2p] = '{0, 8, 6, 1, 2, 3, 1, 2, 5, 3, 1, 2};

  // Every macro instance records its path (one-port macros through their index wrapper, the
  // two-port macro directly).
  bind elm_asap7_ram_macro tb_elm_ram_macro_probe u_probe ();
  bind fakeregfile_32x46 tb_elm_ram_macro_probe u_probe ();

  logic        clk;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    void'($urandom(32'h0a5a_7001));
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 2 * NumCycles) $fatal(1, "watchdog: test did not finish");
    if (cycle == NumCycles) begin
      $display("PASS");
      $finish;
    end
  end

  for (genvar gi = 0; gi < Num1p; gi++) begin : gen_1p
    localparam int unsigned NumWords = Words1p[gi];
    localparam int unsigned DataWidth = Bits1p[gi];
    localparam int unsigned AddrWidth = $clog2(NumWords);

    logic                        req;
    logic                        we;
    logic        [AddrWidth-1:0] addr;
    logic        [DataWidth-1:0] wdata;
    logic        [DataWidth-1:0] rdata;
    logic        [DataWidth-1:0] model        [NumWords];
    bit                          known        [NumWords];
    logic        [DataWidth-1:0] expected;
    bit                          expect_known;
    int unsigned                 reads;
    int unsigned                 macros;

    elm_ram_1p #(
        .NumWords  (NumWords),
        .DataWidth (DataWidth),
        .ForceMacro(Force1p[gi])
    ) u_ram (
        .clk_i  (clk),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    initial begin
      req          = 1'b0;
      we           = 1'b0;
      addr         = '0;
      wdata        = '0;
      expect_known = 1'b0;
      reads        = 0;
      forever begin
        @(posedge clk);
        if (expect_known && rdata !== expected) begin
          $fatal(1, "ram_1p %0dx%0d: read data %h, expected %h", NumWords, DataWidth, rdata,
                 expected);
        end
        if (req && we) begin
          model[addr] = wdata;
          known[addr] = 1'b1;
        end else if (req) begin
          expect_known = known[addr];
          expected     = model[addr];
          if (known[addr]) reads++;
        end
        req <= ($urandom_range(99) < 70);
        we <= ($urandom_range(99) < 45);
        // Half of the accesses go to a small window so that reads hit written words.
        addr <= AddrWidth'(($urandom_range(
            99
        ) < 50) ? $urandom_range(
            NumWords - 1
        ) : $urandom_range(
            15
        ) * (NumWords / 16));
        wdata <= DataWidth'({$urandom(), $urandom(), $urandom(), $urandom()});
      end
    end

    // Macro count, after the probes have recorded their paths at time zero.
    initial begin
      #1;
      macros = tb_elm_ram_macro_pkg::count_under({$sformatf("%m"), ".u_ram"});
      if (macros != Macros1p[gi]) begin
        $fatal(1, "ram_1p %0dx%0d: %0d macros, expected %0d", NumWords, DataWidth, macros,
               Macros1p[gi]);
      end
    end

    final begin
      if (reads < NumCycles / 20) $fatal(1, "ram_1p %0dx%0d: too few reads", NumWords, DataWidth);
    end
  end

  for (genvar gi = 0; gi < Num2p; gi++) begin : gen_2p
    localparam int unsigned NumWords = Words2p[gi];
    localparam int unsigned DataWidth = Bits2p[gi];
    localparam int unsigned AddrWidth = $clog2(NumWords);

    logic                        rd_en;
    logic        [AddrWidth-1:0] rd_addr;
    logic        [DataWidth-1:0] rd_data;
    logic                        wr_en;
    logic        [AddrWidth-1:0] wr_addr;
    logic        [DataWidth-1:0] wr_data;
    logic        [DataWidth-1:0] model        [NumWords];
    bit                          known        [NumWords];
    logic        [DataWidth-1:0] expected;
    bit                          expect_known;
    int unsigned                 collisions;
    logic        [AddrWidth-1:0] next_rd_addr;
    int unsigned                 macros;

    elm_ram_2p #(
        .NumWords  (NumWords),
        .DataWidth (DataWidth),
        .ForceMacro(Force2p[gi])
    ) u_ram (
        .clk_i    (clk),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data)
    );

    initial begin
      rd_en        = 1'b0;
      rd_addr      = '0;
      wr_en        = 1'b0;
      wr_addr      = '0;
      wr_data      = '0;
      expect_known = 1'b0;
      collisions   = 0;
      forever begin
        @(posedge clk);
        if (expect_known && rd_data !== expected) begin
          $fatal(1, "ram_2p %0dx%0d: read data %h, expected %h", NumWords, DataWidth, rd_data,
                 expected);
        end
        if (rd_en) begin
          expect_known = known[rd_addr];
          expected     = model[rd_addr];
          if (wr_en && wr_addr == rd_addr && known[rd_addr]) collisions++;
        end
        if (wr_en) begin
          model[wr_addr] = wr_data;
          known[wr_addr] = 1'b1;
        end
        // One write in five goes to the address of the read of the same cycle.
        next_rd_addr = AddrWidth'($urandom_range(NumWords - 1));
        rd_en <= ($urandom_range(99) < 60);
        rd_addr <= next_rd_addr;
        wr_en <= ($urandom_range(99) < 50);
        wr_addr <= ($urandom_range(
            99
        ) < 20) ? next_rd_addr : AddrWidth'($urandom_range(
            NumWords - 1
        ));
        wr_data <= DataWidth'({
          $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
        });
      end
    end

    // Macro count, after the probes have recorded their paths at time zero.
    initial begin
      #1;
      macros = tb_elm_ram_macro_pkg::count_under({$sformatf("%m"), ".u_ram"});
      if (macros != Macros2p[gi]) begin
        $fatal(1, "ram_2p %0dx%0d: %0d macros, expected %0d", NumWords, DataWidth, macros,
               Macros2p[gi]);
      end
    end

    final begin
      if (collisions < 50) $fatal(1, "ram_2p %0dx%0d: too few collisions", NumWords, DataWidth);
    end
  end

endmodule
