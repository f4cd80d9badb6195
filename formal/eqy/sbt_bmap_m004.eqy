[gold]
read_slang -I include gold/sbt_bmap.v sbt_bmap_m004_view.sv --top sbt_bmap_m004_view
prep -top sbt_bmap_m004_view

[gate]
read_slang -I include gate/sbt_bmap.v sbt_bmap_m004_view.sv --top sbt_bmap_m004_view
prep -top sbt_bmap_m004_view

# The partial-map bits differ between the copies in every lane without a
# partial map, so only their masked form is matched.
[match sbt_bmap_m004_view]
gold-nomatch u_bmap.sbt_bmp_pmap_bits_s5
gate-nomatch u_bmap.sbt_bmp_pmap_bits_s5
gold-nomatch bmap_pmap_bits_s5
gate-nomatch bmap_pmap_bits_s5

[strategy sat]
use sat
depth 2
