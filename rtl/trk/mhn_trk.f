rtl/trk/mhn_trk_pkg.sv
-f rtl/haz/mhn_haz.f
-f rtl/binv/mhn_binv.f
rtl/trk/mhn_trk_stash.sv
rtl/trk/mhn_trk_phase.sv
rtl/trk/mhn_trk_reinstall.sv
rtl/trk/mhn_trk_entry.sv
rtl/trk/mhn_trk_lookup.sv
rtl/trk/mhn_trk_mem.sv
rtl/trk/mhn_trk_rsp.sv
rtl/trk/mhn_trk_ack.sv
rtl/trk/mhn_trk_wake.sv
rtl/trk/mhn_trk_handover.sv
rtl/trk/mhn_trk_jobs.sv
rtl/trk/mhn_trk_rsp_in.sv
rtl/trk/mhn_trk_offer.sv
rtl/trk/mhn_trk_port.sv
rtl/trk/mhn_trk.sv
