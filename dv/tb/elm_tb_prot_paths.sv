// elm_tb_prot_paths: names the path of every AR and AW on the core's AXI master for the AxPROT
// check of elm_axi_checker (doc/units/biu.rst, "AxPROT").
//
// Function: records the address of every AR and AW that a requester of the bus interface hands
//   over on its own port (D-cache refills, write-backs, device accesses, I-cache refills: the
//   elm_core wiring of the bus interface's ports, doc/units/biu.rst) and the line of every
//   page-table walker request to the D-cache. A master AR or AW is named by the port whose
//   oldest matching handed-over request has its address (the bus interface forwards addresses
//   unchanged); a D-cache refill of a line a walker asked for within WalkWindow cycles is a
//   walker read. priv_o is the effective data privilege of the device access from the CSR
//   state (MPRV and MPP applied): 1 for S and M, 0 for U.
// Latency: the names are computed at the falling clock edge for the AR and AW valid in that
//   cycle, so the checker reads them at the next rising edge, the handshake edge.
module elm_tb_prot_paths #(
    parameter int unsigned NumPorts = 4,  // requester ports of the bus interface
    parameter int unsigned PortDcRefill = 0,  // D-cache refill reads
    parameter int unsigned PortDcWb = 1,  // D-cache write-backs
    parameter int unsigned PortDevice = 2,  // device loads and stores
    parameter int unsigned PortIcache = 3,  // I-cache refills
    parameter int unsigned WalkWindow = 4096  // cycles a walker line stays a walker read
) (
    input logic clk_i,  // core clock
    input logic rst_ni,  // core reset, active low
    input elm_bus_pkg::elm_axi_req_t port_req_i[NumPorts],  // requester ports (to the BIU)
    input elm_bus_pkg::elm_axi_rsp_t port_rsp_i[NumPorts],  // their ready signals
    input elm_bus_pkg::elm_axi_req_t axi_req_i,  // master port
    input elm_bus_pkg::elm_axi_rsp_t axi_rsp_i,  // its ready signals
    input logic walk_valid_i,  // walker request to the D-cache accepted
    input logic [55:0] walk_pa_i,  // its physical address
    input logic [1:0] priv_i,  // current privilege (elm_pkg::priv_e)
    input logic mprv_i,  // mstatus.MPRV
    input logic [1:0] mpp_i,  // mstatus.MPP
    output logic [2:0] ar_path_o,  // path of the master AR (elm_axi_checker Path*)
    output logic [2:0] aw_path_o,  // path of the master AW
    output logic priv_o  // privilege of a device access
);
  localparam logic [2:0] PathNone = 3'd0;
  localparam logic [2:0] PathFetch = 3'd1;
  localparam logic [2:0] PathRefill = 3'd2;
  localparam logic [2:0] PathWalk = 3'd3;
  localparam logic [2:0] PathWb = 3'd4;
  localparam logic [2:0] PathDev = 3'd5;

  longint unsigned ar_q[NumPorts][$];  // handed-over AR addresses per port, oldest first
  longint unsigned aw_q[NumPorts][$];  // handed-over AW addresses per port
  longint unsigned walk_line[longint unsigned];  // walker line -> last cycle it was asked for
  longint unsigned cycle = 0;
  int ar_port = -1;  // port of the master AR of this cycle
  int aw_port = -1;

  // The first of ports a and b with a handed-over request at addr, or -1.
  function automatic int find(bit write, longint unsigned addr, int unsigned a, int unsigned b);
    int unsigned ports[2] = '{a, b};
    foreach (ports[k]) begin
      if (write) begin
        foreach (aw_q[ports[k]][i]) if (aw_q[ports[k]][i] == addr) return int'(ports[k]);
      end else begin
        foreach (ar_q[ports[k]][i]) if (ar_q[ports[k]][i] == addr) return int'(ports[k]);
      end
    end
    return -1;
  endfunction

  function automatic void pop(bit write, int unsigned p, longint unsigned addr);
    if (write) begin
      foreach (aw_q[p][i]) begin
        if (aw_q[p][i] == addr) begin
          aw_q[p].delete(i);
          return;
        end
      end
    end else begin
      foreach (ar_q[p][i]) begin
        if (ar_q[p][i] == addr) begin
          ar_q[p].delete(i);
          return;
        end
      end
    end
  endfunction

  always @(negedge clk_i) begin
    automatic longint unsigned ar_addr = 64'(axi_req_i.ar.addr);
    automatic longint unsigned aw_addr = 64'(axi_req_i.aw.addr);
    ar_path_o = PathNone;
    aw_path_o = PathNone;
    ar_port   = -1;
    aw_port   = -1;
    if (axi_req_i.ar_valid) begin
      ar_port = find(1'b0, ar_addr, PortIcache, PortDcRefill);
      if (ar_port < 0) ar_port = find(1'b0, ar_addr, PortDevice, PortDevice);
      if (ar_port == int'(PortIcache)) ar_path_o = PathFetch;
      else if (ar_port == int'(PortDevice)) ar_path_o = PathDev;
      else if (ar_port == int'(PortDcRefill)) begin
        ar_path_o = PathRefill;
        if (walk_line.exists(ar_addr & ~64'h3f) && cycle - walk_line[ar_addr&~64'h3f] <= WalkWindow)
          ar_path_o = PathWalk;
      end
    end
    if (axi_req_i.aw_valid) begin
      aw_port = find(1'b1, aw_addr, PortDcWb, PortDevice);
      if (aw_port == int'(PortDcWb)) aw_path_o = PathWb;
      else if (aw_port == int'(PortDevice)) aw_path_o = PathDev;
    end
    // Effective data privilege: MPRV in M mode takes MPP.
    priv_o = ((priv_i == 2'b11 && mprv_i) ? mpp_i : priv_i) != 2'b00;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (ar_q[p]) ar_q[p].delete();
      foreach (aw_q[p]) aw_q[p].delete();
      walk_line.delete();
    end else begin
      cycle++;
      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready && ar_port >= 0) begin
        pop(1'b0, ar_port, 64'(axi_req_i.ar.addr));
      end
      if (axi_req_i.aw_valid && axi_rsp_i.aw_ready && aw_port >= 0) begin
        pop(1'b1, aw_port, 64'(axi_req_i.aw.addr));
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (port_req_i[p].ar_valid && port_rsp_i[p].ar_ready) begin
          ar_q[p].push_back(64'(port_req_i[p].ar.addr));
        end
        if (port_req_i[p].aw_valid && port_rsp_i[p].aw_ready) begin
          aw_q[p].push_back(64'(port_req_i[p].aw.addr));
        end
      end
      if (walk_valid_i) walk_line[64'(walk_pa_i)&~64'h3f] = cycle;
    end
  end
endmodule : elm_tb_prot_paths
