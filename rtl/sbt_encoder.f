+incdir+rtl/include
rtl/lib/sbt_ram_rf.v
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
