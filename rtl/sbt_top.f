+incdir+rtl/include
rtl/lib/sim/fakeregfile_64x64.v
rtl/lib/sim/fakeram_256x128.v
rtl/lib/sbt_sync_cell.v
rtl/lib/sbt_reset_sync.v
rtl/lib/sbt_reset_bridge.v
rtl/lib/sbt_pulse_sync.v
rtl/lib/sbt_ram_2c.v
rtl/lib/sbt_ram_1p.v
rtl/lib/sbt_ram_rf.v
rtl/encoder/sbt_timebase.v
rtl/encoder/sbt_ingress.v
rtl/encoder/sbt_filter.v
rtl/encoder/sbt_sync.v
rtl/encoder/sbt_sync_count.v
rtl/encoder/sbt_ras.v
rtl/encoder/sbt_bmap.v
rtl/encoder/sbt_items.v
rtl/encoder/sbt_frontend.v
rtl/encoder/sbt_evq.v
rtl/encoder/sbt_bq.v
rtl/encoder/sbt_trim.v
rtl/encoder/sbt_dq.v
rtl/encoder/sbt_dcmp.v
rtl/encoder/sbt_enc_data.v
rtl/encoder/sbt_addr.v
rtl/encoder/sbt_jtc.v
rtl/encoder/sbt_former.v
rtl/encoder/sbt_packer.v
rtl/encoder/sbt_backend.v
rtl/encoder/sbt_enc_back.v
rtl/encoder/sbt_encoder.v
rtl/fabric/sbt_enc_fifo.v
rtl/fabric/sbt_funnel.v
rtl/fabric/sbt_sram_sink.v
rtl/fabric/sbt_regs.v
rtl/fabric/sbt_axi_count.v
rtl/fabric/sbt_axi_writer.v
rtl/fabric/sbt_fabric.v
rtl/sbt_top.v
