# Core TLB at the formal configuration: one answer per request, answers on
# the hit lane exactly at T+2, every lookup answered by T+22 when
# the environment answers promptly, and nothing of a squashed instruction
# promoted, not even for an older access that took over its entry. The hit,
# answer and bound tasks cut the L1s and the shadow buffer loose (their
# outputs become free), which only widens what the miss path may see. The
# scopes task adds scopes that cover no key of the miss handler, and each
# one may delay the answer by its cycle.
[tasks]
hit    bmc cut full
answer bmc cut narrow
bound  bmc cut prompt
squash bmc narrow cutl1 cutfence
squashcover narrow cutl1 cutfence
epoch  bmc narrow cutl1 cutfence
cover  narrow
scopes bmc cut freescopes
scopescover cut freescopes

[options]
hit: mode bmc
hit: depth 20
answer: mode bmc
answer: depth 11
bound: mode bmc
bound: depth 26
scopes: mode bmc
scopes: depth 26
scopescover: mode cover
scopescover: depth 26
squash: mode bmc
squash: depth 18
squashcover: mode cover
squashcover: depth 18
epoch: mode bmc
epoch: depth 16
cover: mode cover
cover: depth 16
hit: timeout 300
answer: timeout 300
bound: timeout 540
squash: timeout 1140
squashcover: timeout 300
epoch: timeout 300
cover: timeout 1080
scopes: timeout 300
scopescover: timeout 900

[engines]
hit: abc bmc3
answer: abc bmc3
bound: abc bmc3
squash: abc &get -n; &scorr; &put; bmc3 -g
epoch: abc bmc3
scopes: abc bmc3
cover: smtbmc yices
squashcover: smtbmc yices
scopescover: smtbmc yices

[script]
full: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_order_matrix.sv gdt_hit_pick.sv gdt_l1_tlb.sv gdt_shadow_promote.sv gdt_shadow_buffer.sv gdt_fence_slot.sv gdt_onehot_index.sv gdt_miss_oldest.sv gdt_miss_insert.sv gdt_miss_refill.sv gdt_miss_answer.sv gdt_miss_lookup.sv gdt_miss_result.sv gdt_miss_waiters.sv gdt_miss_entries.sv gdt_miss_walk_req.sv gdt_miss_handler.sv gdt_core_tlb.sv gdt_core_tlb_fv.sv --top gdt_core_tlb_fv
narrow: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_order_matrix.sv gdt_hit_pick.sv gdt_l1_tlb.sv gdt_shadow_promote.sv gdt_shadow_buffer.sv gdt_fence_slot.sv gdt_onehot_index.sv gdt_miss_oldest.sv gdt_miss_insert.sv gdt_miss_refill.sv gdt_miss_answer.sv gdt_miss_lookup.sv gdt_miss_result.sv gdt_miss_waiters.sv gdt_miss_entries.sv gdt_miss_walk_req.sv gdt_miss_handler.sv gdt_core_tlb.sv gdt_core_tlb_fv.sv --top gdt_core_tlb_fv -G Window=8 -G RetireWidth=1
prompt: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_order_matrix.sv gdt_hit_pick.sv gdt_l1_tlb.sv gdt_shadow_promote.sv gdt_shadow_buffer.sv gdt_fence_slot.sv gdt_onehot_index.sv gdt_miss_oldest.sv gdt_miss_insert.sv gdt_miss_refill.sv gdt_miss_answer.sv gdt_miss_lookup.sv gdt_miss_result.sv gdt_miss_waiters.sv gdt_miss_entries.sv gdt_miss_walk_req.sv gdt_miss_handler.sv gdt_core_tlb.sv gdt_core_tlb_fv.sv --top gdt_core_tlb_fv -G Window=8 -G RetireWidth=1 -G Prompt=1 -G AnswerBound=22
freescopes: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_order_matrix.sv gdt_hit_pick.sv gdt_l1_tlb.sv gdt_shadow_promote.sv gdt_shadow_buffer.sv gdt_fence_slot.sv gdt_onehot_index.sv gdt_miss_oldest.sv gdt_miss_insert.sv gdt_miss_refill.sv gdt_miss_answer.sv gdt_miss_lookup.sv gdt_miss_result.sv gdt_miss_waiters.sv gdt_miss_entries.sv gdt_miss_walk_req.sv gdt_miss_handler.sv gdt_core_tlb.sv gdt_core_tlb_fv.sv --top gdt_core_tlb_fv -G Window=8 -G RetireWidth=1 -G Prompt=1 -G FreeScopes=1 -G AnswerBound=22
prep -top gdt_core_tlb_fv
memory_map
opt -fast
hit: chformal -assert -remove c:*f_no_squashed* c:*f_promote_retired* c:*f_answer* c:*f_ack_kind* c:*f_pending* c:*f_stale_walk*
answer: chformal -assert -remove c:*f_no_squashed* c:*f_promote_retired* c:*f_hit_at_two* c:*f_pending* c:*f_stale_walk*
squash: chformal -assert -remove c:*f_answer* c:*f_hit_at_two* c:*f_ack_kind* c:*f_pending* c:*f_stale_walk*
epoch: chformal -assert -remove c:*f_no_squashed* c:*f_promote_retired* c:*f_answer* c:*f_hit_at_two* c:*f_ack_kind* c:*f_pending*
bound: chformal -assert -remove c:*f_no_squashed* c:*f_promote_retired* c:*f_answer_live* c:*f_answer_once* c:*f_hit_at_two* c:*f_ack_kind* c:*f_stale_walk*
freescopes: chformal -assert -remove c:*f_no_squashed* c:*f_promote_retired* c:*f_answer_live* c:*f_answer_once* c:*f_hit_at_two* c:*f_ack_kind* c:*f_pending* c:*f_stale_walk*
scopescover: chformal -cover -remove c:*c_promotion_after_squash* c:*c_squash_live* c:*_meets_entry*
cover: chformal -cover -remove c:*_meets_entry*
squashcover: chformal -cover -remove c:*c_walk_insert* c:*c_hit_answer* c:*c_refill_answer* c:*c_fence_answer* c:*c_squash_live* c:*c_itlb_insert* c:*c_dtlb_insert* c:*c_slice_record* c:*c_promotion_after_squash*
cut: cutpoint w:u_dut.u_itlb.hit_o w:u_dut.u_itlb.hit_perm_ok_o w:u_dut.u_itlb.hit_entry_o w:u_dut.u_dtlb.hit_o w:u_dut.u_dtlb.hit_perm_ok_o w:u_dut.u_dtlb.hit_entry_o w:u_dut.u_shadow.hit_o w:u_dut.u_shadow.hit_perm_ok_o w:u_dut.u_shadow.hit_entry_o w:u_dut.u_shadow.prm_valid_o w:u_dut.u_shadow.prm_o w:u_dut.u_shadow.itlb_ins_valid_o w:u_dut.u_shadow.dtlb_ins_valid_o w:u_dut.u_shadow.itlb_ins_entry_o w:u_dut.u_shadow.dtlb_ins_entry_o
cut: opt_clean
cutl1: cutpoint w:u_dut.u_itlb.hit_o w:u_dut.u_itlb.hit_perm_ok_o w:u_dut.u_itlb.hit_entry_o w:u_dut.u_dtlb.hit_o w:u_dut.u_dtlb.hit_perm_ok_o w:u_dut.u_dtlb.hit_entry_o
cutl1: opt_clean
cutfence: cutpoint w:u_dut.u_fence.busy_o w:u_dut.u_fence.fence_valid_o w:u_dut.u_fence.fence_o w:u_dut.u_fence.ack_valid_o w:u_dut.u_fence.ack_rob_o
cutfence: opt_clean

[files]
../../rtl/pkg/gdt_pkg.sv
../../rtl/pkg/gdt_xlate_pkg.sv
../../rtl/pkg/gdt_tree_table.svh
../../rtl/core/gdt_order_matrix.sv
../../rtl/core/gdt_hit_pick.sv
../../rtl/core/gdt_l1_tlb.sv
../../rtl/core/gdt_shadow_promote.sv
../../rtl/core/gdt_shadow_buffer.sv
../../rtl/core/gdt_fence_slot.sv
../../rtl/common/gdt_onehot_index.sv
../../rtl/core/gdt_miss_oldest.sv
../../rtl/core/gdt_miss_insert.sv
../../rtl/core/gdt_miss_refill.sv
../../rtl/core/gdt_miss_answer.sv
../../rtl/core/gdt_miss_lookup.sv
../../rtl/core/gdt_miss_result.sv
../../rtl/core/gdt_miss_waiters.sv
../../rtl/core/gdt_miss_entries.sv
../../rtl/core/gdt_miss_walk_req.sv
../../rtl/core/gdt_miss_handler.sv
../../rtl/core/gdt_core_tlb.sv
gdt_core_tlb_fv.sv
gdt_fv_reset.svh
gdt_fv_driver.svh

