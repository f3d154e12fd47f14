// elm_bus_pkg: channel structs of the core's external interfaces.
//
// AXI4 master (AMBA AXI4 protocol): 56-bit physical address, 128-bit data, 4-bit ID (16 IDs; a
// configuration may use fewer), INCR and WRAP bursts. The five channels are bundled into one
// request struct (master to slave: AW, W, AR payloads with their valid bits, B and R ready) and one
// response struct (slave to master), passed to the core as the type parameters axi_req_t and
// axi_rsp_t.
//
// Snoop channel from the inclusive cluster L2: one request channel (L2 to core, valid/ready) and
// one response channel (core to L2, valid/ready), exactly one response per accepted request,
// responses in request order. Dirty data leaves the core through the AXI write channel as a
// write-back; the response of a snoop that found a dirty line is sent only after that
// write-back's B response, so the L2 owns the data before it sees the response.
package elm_bus_pkg;

  // ---------------------------------------------------------------------------------------------
  // AXI4 widths and encodings
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned AxiAddrWidth = 56;  // physical address bits (Sv39 PPN space)
  localparam int unsigned AxiDataWidth = 128;  // data bus width
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;  // byte strobes
  localparam int unsigned AxiIdWidth = 4;  // 16 transaction IDs

  typedef logic [AxiAddrWidth-1:0] axi_addr_t;
  typedef logic [AxiDataWidth-1:0] axi_data_t;
  typedef logic [AxiStrbWidth-1:0] axi_strb_t;
  typedef logic [AxiIdWidth-1:0] axi_id_t;

  typedef enum logic [1:0] {
    AxiBurstFixed = 2'b00,
    AxiBurstIncr  = 2'b01,
    AxiBurstWrap  = 2'b10
  } axi_burst_e;

  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespExokay = 2'b01,
    AxiRespSlverr = 2'b10,
    AxiRespDecerr = 2'b11
  } axi_resp_e;

  // AxCACHE values used by the core (AXI4 memory types).
  localparam logic [3:0] AxiCacheDevice = 4'b0000;  // device non-bufferable
  localparam logic [3:0] AxiCacheWriteBack = 4'b1111;  // write-back, read and write allocate

  // AxPROT bit positions.
  localparam int unsigned AxiProtPrivBit = 0;  // 1: privileged access
  localparam int unsigned AxiProtNsecBit = 1;  // 1: non-secure
  localparam int unsigned AxiProtInstrBit = 2;  // 1: instruction fetch

  // ---------------------------------------------------------------------------------------------
  // AXI4 channel payloads
  // ---------------------------------------------------------------------------------------------
  // Address channel (AW and AR share the layout).
  typedef struct packed {
    axi_id_t    id;     // transaction ID
    axi_addr_t  addr;   // start address
    logic [7:0] len;    // beats minus one
    logic [2:0] size;   // log2 of bytes per beat
    axi_burst_e burst;  // INCR or WRAP
    logic       lock;   // exclusive access (unused by the core, always 0)
    logic [3:0] cache;  // memory type
    logic [2:0] prot;   // protection type
    logic [3:0] qos;    // quality of service (0)
  } axi_ax_t;

  // Write data channel.
  typedef struct packed {
    axi_data_t data;  // write data
    axi_strb_t strb;  // byte strobes
    logic      last;  // last beat of the burst
  } axi_w_t;

  // Write response channel.
  typedef struct packed {
    axi_id_t   id;    // transaction ID
    axi_resp_e resp;  // OKAY, SLVERR or DECERR
  } axi_b_t;

  // Read data channel.
  typedef struct packed {
    axi_id_t   id;    // transaction ID
    axi_data_t data;  // read data
    axi_resp_e resp;  // OKAY, SLVERR or DECERR
    logic      last;  // last beat of the burst
  } axi_r_t;

  // Master to slave.
  typedef struct packed {
    axi_ax_t aw;        // write address
    logic    aw_valid;  // write address valid
    axi_w_t  w;         // write data
    logic    w_valid;   // write data valid
    logic    b_ready;   // write response ready
    axi_ax_t ar;        // read address
    logic    ar_valid;  // read address valid
    logic    r_ready;   // read data ready
  } elm_axi_req_t;

  // Slave to master.
  typedef struct packed {
    logic   aw_ready;  // write address ready
    logic   w_ready;   // write data ready
    axi_b_t b;         // write response
    logic   b_valid;   // write response valid
    logic   ar_ready;  // read address ready
    axi_r_t r;         // read data
    logic   r_valid;   // read data valid
  } elm_axi_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Snoop channel
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SnoopInvalidate      = 2'd0,  // drop the line, dirty data discarded (L2 holds the copy)
    SnoopClean           = 2'd1,  // write back dirty data, keep the line clean
    SnoopCleanInvalidate = 2'd2   // write back dirty data, then drop the line
  } snoop_op_e;

  typedef enum logic [1:0] {
    SnoopRespOkay  = 2'd0,  // operation done
    SnoopRespError = 2'd2   // write-back of dirty data failed (SLVERR/DECERR): line dropped
  } snoop_resp_e;

  // L2 to core: snoop request and ready for the snoop response.
  typedef struct packed {
    logic      req_valid;  // snoop request valid
    snoop_op_e op;         // operation
    axi_addr_t addr;       // physical address; the low six bits (offset in a 64-byte line) ignored
    logic      rsp_ready;  // L2 accepts the snoop response
  } elm_snoop_req_t;

  // Core to L2: request ready and snoop response.
  typedef struct packed {
    logic        req_ready;  // core accepts the snoop request
    logic        rsp_valid;  // snoop response valid
    snoop_resp_e resp;       // outcome
    logic        hit;        // the line was present in the L1 data cache
    logic        dirty;      // the line was dirty (written back for clean operations)
  } elm_snoop_rsp_t;

endpackage : elm_bus_pkg
