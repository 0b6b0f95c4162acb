// Signals, instance and clock of gdt_miss_handler for its unit benches,
// which give Cfg and CoreId
logic         clk;
logic         rst_n;
ctrl_t        ctrl;
csr_t         csr;
logic         miss_valid;
core_req_t    miss_req;
tlb_ctx_t     miss_ctx;
logic         miss_sum;
logic         miss_mxr;
logic         miss_gmxr;
logic [1:0]   inflight;
logic         room;
logic         room_head;
logic         hold;
rob_idx_t     retire_ptr;
logic         squash_valid;
rob_idx_t     squash_idx;
logic         refill_valid;
core_rsp_t    refill;
logic         fence_ack_valid;
rob_idx_t     fence_ack_rob;
logic         fence_ack_taken;
logic         shadow_ins_valid;
shadow_ins_t  shadow_ins;
logic         slc_req_valid;
logic         slc_req_ready;
slice_req_t   slc_req;
logic         slc_rsp_valid;
slice_rsp_t   slc_rsp;
logic         walk_req_valid;
logic         walk_req_ready;
walk_req_t    walk_req;
logic         walk_rsp_valid;
walk_rsp_t    walk_rsp;
logic [MaxMissEntries-1:0] miss_live;
logic [MaxMissEntries-1:0] miss_nonspec;
epoch_t       epoch;
logic         inv_apply;
scope_t       inv_scope;
logic         l2_hit_event;
logic [ConflictCountWidth-1:0] conflict_count;
logic         walk_event;

// The core TLB registers each waiter's squash coverage from its port
// squash. The squash inputs here are the registered ones, so the coverage
// is found in the same cycle.
rob_idx_t [Cfg.WaiterSlots-1:0] waiter_rob;
logic     [Cfg.WaiterSlots-1:0] waiter_write;
logic     [Cfg.WaiterSlots-1:0] waiter_squash;

always_comb begin
  for (int unsigned w = 0; w < Cfg.WaiterSlots; w++) begin
    rob_idx_t distance;
    distance         = rob_idx_t'(waiter_rob[w] - squash_idx);
    waiter_squash[w] = squash_valid && ((rob_idx_t'(squash_idx + 1'b1) == retire_ptr) ||
                       ((distance != '0) && !distance[RobIdxWidth-1]));
  end
end

gdt_miss_handler #(
  .Cfg    (Cfg),
  .CoreId (CoreId),
  .rsp_t  (core_rsp_t)
) dut (
  .clk_i              (clk),
  .rst_ni             (rst_n),
  .ctrl_i             (ctrl),
  .csr_i              (csr),
  .miss_valid_i       (miss_valid),
  .miss_req_i         (miss_req),
  .miss_ctx_i         (miss_ctx),
  .miss_sum_i         (miss_sum),
  .miss_mxr_i         (miss_mxr),
  .miss_gmxr_i        (miss_gmxr),
  .inflight_i         (inflight),
  .room_o             (room),
  .room_head_o        (room_head),
  .hold_o             (hold),
  .retire_ptr_i       (retire_ptr),
  .squash_valid_i     (squash_valid),
  .squash_idx_i       (squash_idx),
  .head_squash_i      (squash_valid && (rob_idx_t'(squash_idx + 1'b1) == retire_ptr)),
  .waiter_rob_o       (waiter_rob),
  .waiter_write_o     (waiter_write),
  .waiter_squash_i    (waiter_squash),
  .refill_valid_o     (refill_valid),
  .refill_o           (refill),
  .fence_ack_valid_i  (fence_ack_valid),
  .fence_ack_rob_i    (fence_ack_rob),
  .fence_ack_taken_o  (fence_ack_taken),
  .shadow_ins_valid_o (shadow_ins_valid),
  .shadow_ins_o       (shadow_ins),
  .slc_req_valid_o    (slc_req_valid),
  .slc_req_ready_i    (slc_req_ready),
  .slc_req_o          (slc_req),
  .slc_rsp_valid_i    (slc_rsp_valid),
  .slc_rsp_i          (slc_rsp),
  .walk_req_valid_o   (walk_req_valid),
  .walk_req_ready_i   (walk_req_ready),
  .walk_req_o         (walk_req),
  .walk_rsp_valid_i   (walk_rsp_valid),
  .walk_rsp_i         (walk_rsp),
  .miss_live_o        (miss_live),
  .miss_nonspec_o     (miss_nonspec),
  .epoch_i            (epoch),
  .inv_apply_i        (inv_apply),
  .inv_scope_i        (inv_scope),
  .l2_hit_event_o     (l2_hit_event),
  .conflict_count_o   (conflict_count),
  .walk_event_o       (walk_event)
);

initial clk = 1'b0;
always #5 clk = ~clk;
