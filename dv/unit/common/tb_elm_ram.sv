// Unit test of elm_ram_1p and elm_ram_2p (generic technology): random reads and writes against
// an array reference model (only written words are compared, content after start is unknown),
// read data held until the next read, old data on a same-address read and write of the 2-port
// RAM, and flip_bit fault injection. The 2-port RAM is marked ForceMacro (a technology choice
// the generic model accepts and ignores), the 1-port RAM keeps the default.
module tb_elm_ram;

  localparam int unsigned NumCycles = 20000;
  localparam int unsigned NumWords = 48;  // not a power of two
  localparam int unsigned DataWidth = 72;
  localparam int unsigned AddrWidth = $clog2(NumWords);

  typedef logic [DataWidth-1:0] data_t;

  logic        clk;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    void'($urandom(32'h0ba5_e0a1));
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 2 * NumCycles) $fatal(1, "watchdog: test did not finish");
    if (cycle == NumCycles) begin
      $display("PASS");
      $finish;
    end
  end

  function automatic data_t rand_data();
    return data_t'({$urandom(), $urandom(), $urandom()});
  endfunction

  // -------------------------------------------------------------------------------------------
  // One-port RAM
  // -------------------------------------------------------------------------------------------
  logic                        p1_req;
  logic                        p1_we;
  logic        [AddrWidth-1:0] p1_addr;
  data_t                       p1_wdata;
  data_t                       p1_rdata;
  data_t                       p1_model        [NumWords];
  bit                          p1_known        [NumWords];
  data_t                       p1_expected;
  bit                          p1_expect_known;
  int unsigned                 p1_reads;

  elm_ram_1p #(
      .NumWords (NumWords),
      .DataWidth(DataWidth)
  ) u_ram_1p (
      .clk_i  (clk),
      .req_i  (p1_req),
      .we_i   (p1_we),
      .addr_i (p1_addr),
      .wdata_i(p1_wdata),
      .rdata_o(p1_rdata)
  );

  initial begin
    p1_req          = 1'b0;
    p1_we           = 1'b0;
    p1_addr         = '0;
    p1_wdata        = '0;
    p1_expect_known = 1'b0;
    p1_reads        = 0;
    forever begin
      @(posedge clk);
      // rdata_o shows the last read until the next read.
      if (p1_expect_known && p1_rdata !== p1_expected) begin
        $fatal(1, "ram_1p: read data %h, expected %h", p1_rdata, p1_expected);
      end
      if (p1_req && p1_we) begin
        p1_model[p1_addr] = p1_wdata;
        p1_known[p1_addr] = 1'b1;
      end else if (p1_req) begin
        p1_expect_known = p1_known[p1_addr];
        p1_expected     = p1_model[p1_addr];
        p1_reads++;
      end
      // Fault injection between accesses.
      if ($urandom_range(99) < 2) begin
        int unsigned w;
        int unsigned b;
        w = $urandom_range(NumWords - 1);
        b = $urandom_range(DataWidth - 1);
        #1;
        u_ram_1p.flip_bit(w, b);
        p1_model[w][b] = ~p1_model[w][b];
      end
      p1_req   <= ($urandom_range(99) < 70);
      p1_we    <= ($urandom_range(99) < 40);
      p1_addr  <= AddrWidth'($urandom_range(NumWords - 1));
      p1_wdata <= rand_data();
    end
  end

  // -------------------------------------------------------------------------------------------
  // Two-port RAM
  // -------------------------------------------------------------------------------------------
  logic                        p2_rd_en;
  logic        [AddrWidth-1:0] p2_rd_addr;
  data_t                       p2_rd_data;
  logic                        p2_wr_en;
  logic        [AddrWidth-1:0] p2_wr_addr;
  data_t                       p2_wr_data;
  data_t                       p2_model        [NumWords];
  bit                          p2_known        [NumWords];
  data_t                       p2_expected;
  bit                          p2_expect_known;
  int unsigned                 p2_collisions;

  elm_ram_2p #(
      .NumWords  (NumWords),
      .DataWidth (DataWidth),
      .ForceMacro(1'b1)
  ) u_ram_2p (
      .clk_i    (clk),
      .rd_en_i  (p2_rd_en),
      .rd_addr_i(p2_rd_addr),
      .rd_data_o(p2_rd_data),
      .wr_en_i  (p2_wr_en),
      .wr_addr_i(p2_wr_addr),
      .wr_data_i(p2_wr_data)
  );

  initial begin
    p2_rd_en        = 1'b0;
    p2_rd_addr      = '0;
    p2_wr_en        = 1'b0;
    p2_wr_addr      = '0;
    p2_wr_data      = '0;
    p2_expect_known = 1'b0;
    p2_collisions   = 0;
    forever begin
      @(posedge clk);
      if (p2_expect_known && p2_rd_data !== p2_expected) begin
        $fatal(1, "ram_2p: read data %h, expected %h", p2_rd_data, p2_expected);
      end
      // The read sees the array before this cycle's write.
      if (p2_rd_en) begin
        p2_expect_known = p2_known[p2_rd_addr];
        p2_expected     = p2_model[p2_rd_addr];
        if (p2_wr_en && p2_wr_addr == p2_rd_addr && p2_known[p2_rd_addr]) p2_collisions++;
      end
      if (p2_wr_en) begin
        p2_model[p2_wr_addr] = p2_wr_data;
        p2_known[p2_wr_addr] = 1'b1;
      end
      if ($urandom_range(99) < 2) begin
        int unsigned w;
        int unsigned b;
        w = $urandom_range(NumWords - 1);
        b = $urandom_range(DataWidth - 1);
        #1;
        u_ram_2p.flip_bit(w, b);
        p2_model[w][b] = ~p2_model[w][b];
      end
      p2_rd_en <= ($urandom_range(99) < 60);
      p2_rd_addr <= AddrWidth'($urandom_range(NumWords - 1));
      p2_wr_en <= ($urandom_range(99) < 50);
      // Often the same address as the read, to exercise collisions.
      p2_wr_addr <= ($urandom_range(
          99
      ) < 20) ? p2_rd_addr : AddrWidth'($urandom_range(
          NumWords - 1
      ));
      p2_wr_data <= rand_data();
    end
  end

  final begin
    if (p1_reads < NumCycles / 4) $fatal(1, "ram_1p: too few reads");
    if (p2_collisions < 50) $fatal(1, "ram_2p: too few read/write collisions (%0d)", p2_collisions);
  end

endmodule
