+define+BW_SIZE_REDUCED
+incdir+syn
-f syn/bw_gnn_macros.f
