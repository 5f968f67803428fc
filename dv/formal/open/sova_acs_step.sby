[tasks]
reset
start
update
gap_0
gap_1
gap_2
gap_3
gap_4
gap_5
gap_6
gap_7
gap_8
gap_9
gap_10
gap_11
gap_12
gap_13
gap_14
gap_15
pair_0_1
pair_0_2
pair_0_3
pair_0_4
pair_0_5
pair_0_6
pair_0_7
pair_0_8
pair_0_9
pair_0_10
pair_0_11
pair_0_12
pair_0_13
pair_0_14
pair_0_15
pair_1_2
pair_1_3
pair_1_4
pair_1_5
pair_1_6
pair_1_7
pair_1_8
pair_1_9
pair_1_10
pair_1_11
pair_1_12
pair_1_13
pair_1_14
pair_1_15
pair_2_3
pair_2_4
pair_2_5
pair_2_6
pair_2_7
pair_2_8
pair_2_9
pair_2_10
pair_2_11
pair_2_12
pair_2_13
pair_2_14
pair_2_15
pair_3_4
pair_3_5
pair_3_6
pair_3_7
pair_3_8
pair_3_9
pair_3_10
pair_3_11
pair_3_12
pair_3_13
pair_3_14
pair_3_15
pair_4_5
pair_4_6
pair_4_7
pair_4_8
pair_4_9
pair_4_10
pair_4_11
pair_4_12
pair_4_13
pair_4_14
pair_4_15
pair_5_6
pair_5_7
pair_5_8
pair_5_9
pair_5_10
pair_5_11
pair_5_12
pair_5_13
pair_5_14
pair_5_15
pair_6_7
pair_6_8
pair_6_9
pair_6_10
pair_6_11
pair_6_12
pair_6_13
pair_6_14
pair_6_15
pair_7_8
pair_7_9
pair_7_10
pair_7_11
pair_7_12
pair_7_13
pair_7_14
pair_7_15
pair_8_9
pair_8_10
pair_8_11
pair_8_12
pair_8_13
pair_8_14
pair_8_15
pair_9_10
pair_9_11
pair_9_12
pair_9_13
pair_9_14
pair_9_15
pair_10_11
pair_10_12
pair_10_13
pair_10_14
pair_10_15
pair_11_12
pair_11_13
pair_11_14
pair_11_15
pair_12_13
pair_12_14
pair_12_15
pair_13_14
pair_13_15
pair_14_15

[options]
mode bmc
depth 2

[engines]
smtbmc yices

[script]
reset: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=1
start: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=2
update: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=3
gap_0: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=0 -G SECOND=0
gap_1: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=1 -G SECOND=1
gap_2: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=2 -G SECOND=2
gap_3: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=3 -G SECOND=3
gap_4: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=4 -G SECOND=4
gap_5: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=5 -G SECOND=5
gap_6: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=6 -G SECOND=6
gap_7: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=7 -G SECOND=7
gap_8: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=8 -G SECOND=8
gap_9: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=9 -G SECOND=9
gap_10: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=10 -G SECOND=10
gap_11: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=11 -G SECOND=11
gap_12: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=12 -G SECOND=12
gap_13: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=13 -G SECOND=13
gap_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=14 -G SECOND=14
gap_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G CHECK=4 -G FIRST=15 -G SECOND=15
pair_0_1: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=1
pair_0_2: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=2
pair_0_3: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=3
pair_0_4: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=4
pair_0_5: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=5
pair_0_6: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=6
pair_0_7: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=7
pair_0_8: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=8
pair_0_9: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=9
pair_0_10: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=10
pair_0_11: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=11
pair_0_12: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=12
pair_0_13: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=13
pair_0_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=14
pair_0_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=0 -G SECOND=15
pair_1_2: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=1 -G SECOND=2
pair_1_3: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=1 -G SECOND=3
pair_1_4: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=1 -G SECOND=4
pair_1_5: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=1 -G SECOND=5
pair_1_6: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=1 -G SECOND=6
pair_1_7: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=1 -G SECOND=7
pair_1_8: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=1 -G SECOND=8
pair_1_9: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=1 -G SECOND=9
pair_1_10: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=1 -G SECOND=10
pair_1_11: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=1 -G SECOND=11
pair_1_12: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=1 -G SECOND=12
pair_1_13: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=1 -G SECOND=13
pair_1_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=1 -G SECOND=14
pair_1_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=1 -G SECOND=15
pair_2_3: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=2 -G SECOND=3
pair_2_4: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=2 -G SECOND=4
pair_2_5: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=2 -G SECOND=5
pair_2_6: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=2 -G SECOND=6
pair_2_7: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=2 -G SECOND=7
pair_2_8: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=2 -G SECOND=8
pair_2_9: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=2 -G SECOND=9
pair_2_10: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=2 -G SECOND=10
pair_2_11: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=2 -G SECOND=11
pair_2_12: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=2 -G SECOND=12
pair_2_13: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=2 -G SECOND=13
pair_2_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=2 -G SECOND=14
pair_2_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=2 -G SECOND=15
pair_3_4: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=3 -G SECOND=4
pair_3_5: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=3 -G SECOND=5
pair_3_6: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=3 -G SECOND=6
pair_3_7: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=3 -G SECOND=7
pair_3_8: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=3 -G SECOND=8
pair_3_9: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=3 -G SECOND=9
pair_3_10: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=3 -G SECOND=10
pair_3_11: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=3 -G SECOND=11
pair_3_12: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=3 -G SECOND=12
pair_3_13: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=3 -G SECOND=13
pair_3_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=3 -G SECOND=14
pair_3_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=3 -G SECOND=15
pair_4_5: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=4 -G SECOND=5
pair_4_6: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=4 -G SECOND=6
pair_4_7: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=4 -G SECOND=7
pair_4_8: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=4 -G SECOND=8
pair_4_9: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=4 -G SECOND=9
pair_4_10: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=4 -G SECOND=10
pair_4_11: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=4 -G SECOND=11
pair_4_12: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=4 -G SECOND=12
pair_4_13: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=4 -G SECOND=13
pair_4_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=4 -G SECOND=14
pair_4_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=4 -G SECOND=15
pair_5_6: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=5 -G SECOND=6
pair_5_7: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=5 -G SECOND=7
pair_5_8: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=5 -G SECOND=8
pair_5_9: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=5 -G SECOND=9
pair_5_10: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=5 -G SECOND=10
pair_5_11: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=5 -G SECOND=11
pair_5_12: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=5 -G SECOND=12
pair_5_13: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=5 -G SECOND=13
pair_5_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=5 -G SECOND=14
pair_5_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=5 -G SECOND=15
pair_6_7: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=6 -G SECOND=7
pair_6_8: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=6 -G SECOND=8
pair_6_9: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=6 -G SECOND=9
pair_6_10: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=6 -G SECOND=10
pair_6_11: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=6 -G SECOND=11
pair_6_12: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=6 -G SECOND=12
pair_6_13: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=6 -G SECOND=13
pair_6_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=6 -G SECOND=14
pair_6_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=6 -G SECOND=15
pair_7_8: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=7 -G SECOND=8
pair_7_9: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=7 -G SECOND=9
pair_7_10: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=7 -G SECOND=10
pair_7_11: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=7 -G SECOND=11
pair_7_12: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=7 -G SECOND=12
pair_7_13: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=7 -G SECOND=13
pair_7_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=7 -G SECOND=14
pair_7_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=7 -G SECOND=15
pair_8_9: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=8 -G SECOND=9
pair_8_10: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=8 -G SECOND=10
pair_8_11: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=8 -G SECOND=11
pair_8_12: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=8 -G SECOND=12
pair_8_13: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=8 -G SECOND=13
pair_8_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=8 -G SECOND=14
pair_8_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=8 -G SECOND=15
pair_9_10: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=9 -G SECOND=10
pair_9_11: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=9 -G SECOND=11
pair_9_12: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=9 -G SECOND=12
pair_9_13: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=9 -G SECOND=13
pair_9_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=9 -G SECOND=14
pair_9_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=9 -G SECOND=15
pair_10_11: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=10 -G SECOND=11
pair_10_12: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=10 -G SECOND=12
pair_10_13: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=10 -G SECOND=13
pair_10_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=10 -G SECOND=14
pair_10_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=10 -G SECOND=15
pair_11_12: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=11 -G SECOND=12
pair_11_13: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=11 -G SECOND=13
pair_11_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=11 -G SECOND=14
pair_11_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=11 -G SECOND=15
pair_12_13: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=12 -G SECOND=13
pair_12_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=12 -G SECOND=14
pair_12_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=12 -G SECOND=15
pair_13_14: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=13 -G SECOND=14
pair_13_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=13 -G SECOND=15
pair_14_15: read_slang -DFORMAL -I rtl rtl/wrc_sova_acs.v wrc_sova_acs_step_formal.sv --top wrc_sova_acs_step_formal -G FIRST=14 -G SECOND=15
prep -top wrc_sova_acs_step_formal
flatten
opt -fast

[files]
rtl/wrc_sova_acs.v ../../../rtl/wrc_sova_acs.v
wrc_sova_acs_step_formal.sv
