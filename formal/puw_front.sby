[tasks]
ref
scan
front
latest
match0
match1
match2
match3
match4
match5
match6
match7
match8
match9
match10
match11
match12
match13
match14
decide
cover_decision
cover_length
cover_reuse

[options]
ref: mode prove
ref: depth 2
scan: mode prove
scan: depth 2
front: mode prove
front: depth 2
latest: mode prove
latest: depth 2
match0: mode prove
match0: depth 2
match1: mode prove
match1: depth 2
match2: mode prove
match2: depth 2
match3: mode prove
match3: depth 2
match4: mode prove
match4: depth 2
match5: mode prove
match5: depth 2
match6: mode prove
match6: depth 2
match7: mode prove
match7: depth 2
match8: mode prove
match8: depth 2
match9: mode prove
match9: depth 2
match10: mode prove
match10: depth 2
match11: mode prove
match11: depth 2
match12: mode prove
match12: depth 2
match13: mode prove
match13: depth 2
match14: mode prove
match14: depth 2
decide: mode prove
decide: depth 2
cover_decision: mode cover
cover_decision: depth 88
cover_length: mode cover
cover_length: depth 90
cover_reuse: mode cover
cover_reuse: depth 91

[engines]
ref: smtbmc bitwuzla
scan: smtbmc bitwuzla
front: smtbmc bitwuzla
latest: smtbmc bitwuzla
match0: smtbmc bitwuzla
match1: smtbmc bitwuzla
match2: smtbmc bitwuzla
match3: smtbmc bitwuzla
match4: smtbmc bitwuzla
match5: smtbmc bitwuzla
match6: smtbmc bitwuzla
match7: smtbmc bitwuzla
match8: smtbmc bitwuzla
match9: smtbmc bitwuzla
match10: smtbmc bitwuzla
match11: smtbmc bitwuzla
match12: smtbmc bitwuzla
match13: smtbmc bitwuzla
match14: smtbmc bitwuzla
decide: smtbmc bitwuzla
cover_decision: smtbmc yices
cover_length: smtbmc yices
cover_reuse: smtbmc yices

[script]
read_slang -D FORMAL --top rjec_puw_front_fv rjec_cand_pkg.sv rjec_puw_pkg.sv rjec_delay.sv rjec_crc64.sv rjec_cand_framer.sv rjec_puw_front.sv rjec_puw_decide.sv rjec_puw_front_ref.sv rjec_puw_front_fv.sv
prep -top rjec_puw_front_fv
ref: chformal -remove */*_A */Scan_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match0_L */Match1_L */Match2_L */Match3_L */Match4_L */Match5_L */Match6_L */Match7_L */Match8_L */Match9_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
scan: chformal -remove */*_A */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match0_L */Match1_L */Match2_L */Match3_L */Match4_L */Match5_L */Match6_L */Match7_L */Match8_L */Match9_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
scan: chformal -assert2assume */Prev_L */Entry_L
front: chformal -remove */*_A */Entry_L */Scan_L */Latest_L */Match0_L */Match1_L */Match2_L */Match3_L */Match4_L */Match5_L */Match6_L */Match7_L */Match8_L */Match9_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */Decide_L
front: chformal -assert2assume */Prev_L
latest: chformal -remove */*_A */Entry_L */Scan_L */Match0_L */Match1_L */Match2_L */Match3_L */Match4_L */Match5_L */Match6_L */Match7_L */Match8_L */Match9_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
latest: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L
match0: chformal -remove */*_A */Entry_L */Scan_L */Match1_L */Match2_L */Match3_L */Match4_L */Match5_L */Match6_L */Match7_L */Match8_L */Match9_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
match0: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L
match1: chformal -remove */*_A */Entry_L */Scan_L */Match2_L */Match3_L */Match4_L */Match5_L */Match6_L */Match7_L */Match8_L */Match9_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
match1: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match0_L
match2: chformal -remove */*_A */Entry_L */Scan_L */Match0_L */Match3_L */Match4_L */Match5_L */Match6_L */Match7_L */Match8_L */Match9_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
match2: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match1_L
match3: chformal -remove */*_A */Entry_L */Scan_L */Match0_L */Match1_L */Match4_L */Match5_L */Match6_L */Match7_L */Match8_L */Match9_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
match3: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match2_L
match4: chformal -remove */*_A */Entry_L */Scan_L */Match0_L */Match1_L */Match2_L */Match5_L */Match6_L */Match7_L */Match8_L */Match9_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
match4: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match3_L
match5: chformal -remove */*_A */Entry_L */Scan_L */Match0_L */Match1_L */Match2_L */Match3_L */Match6_L */Match7_L */Match8_L */Match9_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
match5: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match4_L
match6: chformal -remove */*_A */Entry_L */Scan_L */Match0_L */Match1_L */Match2_L */Match3_L */Match4_L */Match7_L */Match8_L */Match9_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
match6: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match5_L
match7: chformal -remove */*_A */Entry_L */Scan_L */Match0_L */Match1_L */Match2_L */Match3_L */Match4_L */Match5_L */Match8_L */Match9_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
match7: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match6_L
match8: chformal -remove */*_A */Entry_L */Scan_L */Match0_L */Match1_L */Match2_L */Match3_L */Match4_L */Match5_L */Match6_L */Match9_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
match8: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match7_L
match9: chformal -remove */*_A */Entry_L */Scan_L */Match0_L */Match1_L */Match2_L */Match3_L */Match4_L */Match5_L */Match6_L */Match7_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
match9: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match8_L
match10: chformal -remove */*_A */Entry_L */Scan_L */Match0_L */Match1_L */Match2_L */Match3_L */Match4_L */Match5_L */Match6_L */Match7_L */Match8_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
match10: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match9_L
match11: chformal -remove */*_A */Entry_L */Scan_L */Match0_L */Match1_L */Match2_L */Match3_L */Match4_L */Match5_L */Match6_L */Match7_L */Match8_L */Match9_L */Match12_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
match11: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match10_L
match12: chformal -remove */*_A */Entry_L */Scan_L */Match0_L */Match1_L */Match2_L */Match3_L */Match4_L */Match5_L */Match6_L */Match7_L */Match8_L */Match9_L */Match10_L */Match13_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
match12: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match11_L
match13: chformal -remove */*_A */Entry_L */Scan_L */Match0_L */Match1_L */Match2_L */Match3_L */Match4_L */Match5_L */Match6_L */Match7_L */Match8_L */Match9_L */Match10_L */Match11_L */Match14_L */VertexLine_L */Decide_L */WordLine_L
match13: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match12_L
match14: chformal -remove */*_A */Entry_L */Scan_L */Match0_L */Match1_L */Match2_L */Match3_L */Match4_L */Match5_L */Match6_L */Match7_L */Match8_L */Match9_L */Match10_L */Match11_L */Match12_L */VertexLine_L */Decide_L */WordLine_L
match14: chformal -assert2assume */Prev_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match13_L
decide: chformal -assert2assume */Prev_L */Entry_L */Scan_L */Framer_L */Front_L */Tag_L */Id_L */Latest_L */Match0_L */Match1_L */Match2_L */Match3_L */Match4_L */Match5_L */Match6_L */Match7_L */Match8_L */Match9_L */Match10_L */Match11_L */Match12_L */Match13_L */Match14_L */VertexLine_L */WordLine_L
cover_decision: chformal -assert -remove
cover_length: chformal -assert -remove
cover_reuse: chformal -assert -remove
cover_decision: chformal -cover -remove */Trailer_C */BackToBack_C */LoadAfterCand_C */OverLength_C
cover_length: chformal -cover -remove */Incomplete_C */LastPosition_C */BackToBack_C */LoadAfterCand_C
cover_reuse: chformal -cover -remove */Incomplete_C */LastPosition_C */OverLength_C */Trailer_C

[files]
../rtl/rjec_assert.svh
../rtl/rjec_cand_pkg.sv
../rtl/rjec_delay.sv
../rtl/rjec_crc64.sv
../rtl/rjec_cand_framer.sv
../rtl/puw/rjec_puw_pkg.sv
../rtl/puw/rjec_puw_front.sv
../rtl/puw/rjec_puw_decide.sv
rjec_puw_front_ref.sv
rjec_puw_front_fv.sv
