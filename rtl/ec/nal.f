// NAL packer of the entropy unit (top fv_nal): sequencer, header generator, row joiner, bit
// packer, emulation prevention, ring writer, slice-table writer, and the common cells they use.
+incdir+rtl/include
rtl/common/fv_arb_rr.v
rtl/common/fv_ram_1r1w.v
rtl/ec/fv_nal_seq.v
rtl/ec/fv_nal_hdr.v
rtl/ec/fv_nal_join.v
rtl/ec/fv_nal_bpk.v
rtl/ec/fv_nal_ep.v
rtl/ec/fv_nal_ring.v
rtl/ec/fv_nal_stab.v
rtl/ec/fv_nal.v
