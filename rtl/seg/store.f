rtl/seg/cro_seg_pkg.sv
rtl/seg/cro_seg_store_pkg.sv
rtl/seg/cro_seg_store_buffer.sv
rtl/seg/cro_seg_store_root.sv
rtl/seg/cro_seg_store_return.sv
rtl/seg/cro_seg_store_slots.sv
rtl/seg/cro_seg_store_gram.sv
rtl/seg/cro_seg_store_port.sv
rtl/seg/cro_seg_store.sv
