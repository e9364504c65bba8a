// =============================================================================
// sre_tcpm.f : TCP monitor RTL file list in compile order
// =============================================================================
+incdir+rtl
+incdir+rtl/tcpm

// shared modules
rtl/common/sre_ram_1r1w.v
rtl/common/sre_fifo_ram.v
rtl/common/sre_skid_buffer.v

// monitor units
rtl/tcpm/sre_tcpm_ingress.v
rtl/tcpm/sre_tcpm_hash.v
rtl/tcpm/sre_tcpm_conn_rules.v
rtl/tcpm/sre_tcpm_conn.v
rtl/tcpm/sre_tcpm_track.v
rtl/tcpm/sre_tcpm_event.v
rtl/tcpm/sre_tcpm_csr.v
rtl/tcpm/sre_tcpm_top.v
