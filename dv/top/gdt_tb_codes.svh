// Port numbers of the interface, privileged and AXI specifications

// Fault causes
localparam bit [4:0] CodeNone           = 5'd0;
localparam bit [4:0] CodeFetchAccess    = 5'd1;
localparam bit [4:0] CodeLoadAccess     = 5'd5;
localparam bit [4:0] CodeStoreAccess    = 5'd7;
localparam bit [4:0] CodeFetchPage      = 5'd12;
localparam bit [4:0] CodeLoadPage       = 5'd13;
localparam bit [4:0] CodeStorePage      = 5'd15;
localparam bit [4:0] CodeFetchGuestPage = 5'd20;
localparam bit [4:0] CodeLoadGuestPage  = 5'd21;
localparam bit [4:0] CodeStoreGuestPage = 5'd23;

// satp and vsatp MODE, and hgatp MODE
localparam bit [3:0] ModeBare   = 4'd0;
localparam bit [3:0] ModeSv39   = 4'd8;
localparam bit [3:0] ModeSv48   = 4'd9;
localparam bit [3:0] ModeSv48x4 = 4'd9;

// Privilege levels
localparam bit [1:0] PrivCodeU = 2'd0;
localparam bit [1:0] PrivCodeS = 2'd1;
localparam bit [1:0] PrivCodeM = 2'd3;

// AXI codes
localparam bit [5:0] AtopCompare = 6'b110001;
localparam bit [1:0] BurstIncr   = 2'b01;
localparam bit [1:0] BurstWrap   = 2'b10;
localparam bit [1:0] RespOkay    = 2'b00;
localparam bit [1:0] RespExOkay  = 2'b01;
localparam bit [1:0] RespSlvErr  = 2'b10;
localparam bit [1:0] RespDecErr  = 2'b11;

// Cause label of a port value. A value that is no interface code comes
// back unchanged with listed clear.
function automatic cause_e cause_of_code(logic [4:0] code, output bit listed);
  listed = 1;
  case (code)
    CodeNone:           return CauseNone;
    CodeFetchAccess:    return CauseFetchAccess;
    CodeLoadAccess:     return CauseLoadAccess;
    CodeStoreAccess:    return CauseStoreAccess;
    CodeFetchPage:      return CauseFetchPage;
    CodeLoadPage:       return CauseLoadPage;
    CodeStorePage:      return CauseStorePage;
    CodeFetchGuestPage: return CauseFetchGuestPage;
    CodeLoadGuestPage:  return CauseLoadGuestPage;
    CodeStoreGuestPage: return CauseStoreGuestPage;
    default: begin
      listed = 0;
      return cause_e'(code);
    end
  endcase
endfunction

// A MODE that no label names goes to the port as written, because the
// unsupported-MODE tests write the number itself (4'd10 for Sv57).
function automatic logic [3:0] satp_mode_code(logic [3:0] mode);
  case (mode)
    SatpBare: return ModeBare;
    SatpSv39: return ModeSv39;
    SatpSv48: return ModeSv48;
    default:  return mode;
  endcase
endfunction

// Tests write hgatp Bare as SatpBare
function automatic logic [3:0] hgatp_mode_code(logic [3:0] mode);
  case (mode)
    SatpBare:    return ModeBare;
    HgatpSv48x4: return ModeSv48x4;
    default:     return mode;
  endcase
endfunction

function automatic logic [1:0] priv_code(priv_e priv);
  case (priv)
    PrivU:   return PrivCodeU;
    PrivS:   return PrivCodeS;
    PrivM:   return PrivCodeM;
    default: return priv;
  endcase
endfunction

// Tests name an AXI error response by its gdt_pkg label
function automatic bit [1:0] resp_code(bit [1:0] resp);
  case (resp)
    AxiRespOkay:   return RespOkay;
    AxiRespExOkay: return RespExOkay;
    AxiRespSlvErr: return RespSlvErr;
    AxiRespDecErr: return RespDecErr;
    default:       return resp;
  endcase
endfunction

// Core port crossings
function automatic core_req_t req_to_port(core_req_t req);
  core_req_t port = req;
  port.priv = priv_e'(priv_code(req.priv));
  return port;
endfunction

function automatic csr_t csr_to_port(csr_t csr);
  csr_t port = csr;
  port.satp_mode  = satp_mode_code(csr.satp_mode);
  port.vsatp_mode = satp_mode_code(csr.vsatp_mode);
  port.hgatp_mode = hgatp_mode_code(csr.hgatp_mode);
  return port;
endfunction

function automatic core_rsp_t rsp_from_port(core_rsp_t rsp);
  core_rsp_t bench = rsp;
  bit        listed;
  bench.cause = cause_of_code(rsp.cause, listed);
  return bench;
endfunction

// A valid answer must carry one of the interface's cause codes. The cause
// of a fence acknowledgment is not specified, so it is not checked.
function automatic void check_answer_code(int cluster, int core, string lane, core_rsp_t rsp);
  bit listed;
  if (rsp.fence_ack) return;
  void'(cause_of_code(rsp.cause, listed));
  if (!listed)
    fail($sformatf({"cluster %0d core %0d: %s answer for ROB %0d has cause %0d, which is no fault ",
                    "code of the interface"}, cluster, core, lane, rsp.rob, rsp.cause));
endfunction

// Both answer lanes of one core port, sampled at a clock edge
function automatic void check_answer_codes(int cluster, int core, logic hit_valid, core_rsp_t hit,
                                           logic refill_valid, core_rsp_t refill);
  if (hit_valid === 1'b1) check_answer_code(cluster, core, "hit-lane", hit);
  if (refill_valid === 1'b1) check_answer_code(cluster, core, "refill-lane", refill);
endfunction

// Field widths that the interface and privileged specifications give. The
// port types come from gdt_pkg, so a width changed there would change the
// ports and the bench together.
function automatic void check_width(string field, int bits, int want);
  if (bits != want) fail($sformatf("%s is %0d bits wide, the specification gives %0d", field, bits, want));
endfunction

function automatic void check_port_widths();
  core_req_t req;
  core_rsp_t rsp;
  csr_t      csr;
  axi_aw_t   aw;
  axi_ar_t   ar;
  axi_r_t    r;
  axi_b_t    b;
  check_width("request va", $bits(req.va), 64);
  check_width("request ROB index", $bits(req.rob), 8);
  check_width("request operand", $bits(req.operand), 16);
  check_width("answer ROB index", $bits(rsp.rob), 8);
  check_width("answer pa", $bits(rsp.pa), 56);
  check_width("answer gpa", $bits(rsp.gpa), 64);
  check_width("satp ASID", $bits(csr.satp_asid), 16);
  check_width("satp PPN", $bits(csr.satp_ppn), 44);
  check_width("hgatp VMID", $bits(csr.hgatp_vmid), 14);
  check_width("AXI ID", $bits(ar.id), 3);
  check_width("AXI read data", $bits(r.data), 64);
  check_width("AXI len", $bits(ar.len), 8);
  check_width("AXI size", $bits(ar.size), 3);
  check_width("AXI burst", $bits(ar.burst), 2);
  check_width("AXI cache", $bits(ar.cache), 4);
  check_width("AXI prot", $bits(ar.prot), 3);
  check_width("AXI qos", $bits(ar.qos), 4);
  check_width("AXI atop", $bits(aw.atop), 6);
  check_width("AXI read response", $bits(r.resp), 2);
  check_width("AXI write response", $bits(b.resp), 2);
  check_width("fabric flit", FabricWidth, 64);
  check_width("cluster number", ClusterIdWidth, 4);
  check_width("APB address", ApbAddrWidth, 12);
  check_width("APB data", ApbDataWidth, 32);
endfunction

// Slice of a 4 KiB page (interface specification, Retire and squash)
function automatic int page_slice(vpn_t vpn);
  return int'(vpn[1:0] ^ vpn[9:8] ^ vpn[17:16] ^ vpn[25:24]) % NumSlices;
endfunction
