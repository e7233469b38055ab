// Branch file: flag ALU, predicate evaluation, architectural flags. Needs rtl/pkg/od_pkg.sv first.
rtl/bfile/od_flag_alu.sv
rtl/bfile/od_pred_eval.sv
rtl/bfile/od_branch_file.sv
