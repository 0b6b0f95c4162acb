# Invalidation switch: nothing lost or duplicated, and the weaker input of
# each output bounded by its counter. Every switch of the formal tree runs
# with the table's loads, with loads free over the register block's clamped
# range and with loads free up to 15, and every switch of the release tree
# with the clamped range.
[tasks]
sw0_table
sw0_clamp
sw0_wide
sw1_table
sw1_clamp
sw1_wide
sw2_table
sw2_clamp
sw2_wide
sw3_table
sw3_clamp
sw3_wide
release0_clamp
release1_clamp
release2_clamp
release3_clamp
release4_clamp
release5_clamp
release6_clamp
release7_clamp
release8_clamp
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 30
timeout 300

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
sw0_table: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Switch=0 -G Override=0
sw0_clamp: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Switch=0 -G Override=1
sw0_wide: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Switch=0 -G LoadLimit=15
sw1_table: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Switch=1 -G Override=0
sw1_clamp: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Switch=1 -G Override=1
sw1_wide: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Switch=1 -G LoadLimit=15
sw2_table: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Switch=2 -G Override=0
sw2_clamp: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Switch=2 -G Override=1
sw2_wide: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Switch=2 -G LoadLimit=15
sw3_table: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Switch=3 -G Override=0
sw3_clamp: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Switch=3 -G Override=1
sw3_wide: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Switch=3 -G LoadLimit=15
release0_clamp: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Release=1 -G Switch=0 -G Override=1
release1_clamp: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Release=1 -G Switch=1 -G Override=1
release2_clamp: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Release=1 -G Switch=2 -G Override=1
release3_clamp: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Release=1 -G Switch=3 -G Override=1
release4_clamp: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Release=1 -G Switch=4 -G Override=1
release5_clamp: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Release=1 -G Switch=5 -G Override=1
release6_clamp: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Release=1 -G Switch=6 -G Override=1
release7_clamp: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Release=1 -G Switch=7 -G Override=1
release8_clamp: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Release=1 -G Switch=8 -G Override=1
cover: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_inv_switch.sv gdt_inv_switch_fv.sv --top gdt_inv_switch_fv -G Switch=0 -G Override=1
prep -top gdt_inv_switch_fv

[files]
../../rtl/pkg/gdt_pkg.sv
../../rtl/pkg/gdt_tree_table.svh
../../rtl/shootdown/gdt_inv_switch.sv
gdt_inv_switch_fv.sv
gdt_fv_reset.svh
gdt_fv_driver.svh
