// Testbench interfaces of the cluster ports

interface gdt_tb_core_if (
  input logic clk
);
  import gdt_pkg::*;

  logic      req_valid;
  logic      req_ready;
  core_req_t req;
  logic      hit_valid;
  core_rsp_t hit;
  logic      refill_valid;
  core_rsp_t refill;
  rob_idx_t  retire_ptr;
  logic      squash_valid;
  rob_idx_t  squash_idx;
  csr_t      csr;
endinterface

interface gdt_tb_axi_if (
  input logic clk
);
  import gdt_pkg::*;

  logic    aw_valid;
  logic    aw_ready;
  axi_aw_t aw;
  logic    w_valid;
  logic    w_ready;
  axi_w_t  w;
  logic    b_valid;
  logic    b_ready;
  axi_b_t  b;
  logic    ar_valid;
  logic    ar_ready;
  axi_ar_t ar;
  logic    r_valid;
  logic    r_ready;
  axi_r_t  r;
endinterface

interface gdt_tb_apb_if (
  input logic clk
);
  import gdt_pkg::*;

  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [ApbAddrWidth-1:0]   paddr;
  logic [ApbDataWidth-1:0]   pwdata;
  logic [ApbDataWidth/8-1:0] pstrb;
  logic [2:0]                pprot;
  logic                      pready;
  logic [ApbDataWidth-1:0]   prdata;
  logic                      pslverr;
endinterface
