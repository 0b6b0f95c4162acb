// Cluster testbench: memory and page tables, reference model, core and AXI models
package gdt_tb_pkg;
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;

  localparam int unsigned NumCores  = 4;
  localparam int unsigned NumSlices = 4;
  localparam int unsigned MissEntries = 8;
  localparam int unsigned WaiterSlots = 16;
  localparam int unsigned WalkContexts = 8;
  localparam int unsigned RobSize   = 128;
  localparam int unsigned WalkSlack = 32;
  localparam int unsigned HeadWaitLimit = 24;

  typedef bit [55:0] paddr_t;
  typedef bit [63:0] vaddr_t;

  typedef enum int {
    PathHit,
    PathL2,
    PathWalk,
    PathFence
  } path_e;

  typedef enum int {
    KindMem,
    KindNop,
    KindBranch,
    KindFence
  } instr_kind_e;

  // PTE flag bits
  localparam bit [7:0] PteV = 8'h01;
  localparam bit [7:0] PteR = 8'h02;
  localparam bit [7:0] PteW = 8'h04;
  localparam bit [7:0] PteX = 8'h08;
  localparam bit [7:0] PteU = 8'h10;
  localparam bit [7:0] PteG = 8'h20;
  localparam bit [7:0] PteA = 8'h40;
  localparam bit [7:0] PteD = 8'h80;
  localparam bit [7:0] PteLeafRw  = PteV | PteR | PteW | PteA | PteD;
  localparam bit [7:0] PteLeafRwx = PteLeafRw | PteX;

  // A slice answer seen by the probe, with the VPN its lookup presented
  typedef struct {
    vpn_t   vpn;
    longint cycle;
    bit     hit;
    int     entry;  // miss entry of the lookup
  } slice_answer_t;

  // A walk request presented to the scheduler in one cycle, taken or held
  typedef struct {
    vpn_t   vpn;
    bit     commit;
    bit     taken;
    longint cycle;
  } walk_seen_t;

  // A page of a core's pool for random traffic
  typedef struct {
    vaddr_t va;
    int     level;
  } page_t;

  int unsigned error_count;
  longint      cycle;

  function automatic void fail(string msg);
    error_count++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  typedef class tb_env;
  typedef class tb_l2_bound;
  typedef class tb_fabric;

  `include "gdt_tb_codes.svh"
  `include "gdt_tb_model.svh"
  `include "gdt_tb_axi.svh"
  `include "gdt_tb_core.svh"
  `include "gdt_tb_env.svh"
  `include "gdt_tb_port_reset.svh"
  `include "gdt_tb_fabric.svh"
  `include "gdt_tb_l2bound.svh"

endpackage
