+define+MERGE_REAL_ALLOC
-f rtl/alloc/files.f
-f dv/unit/merge/tb.f
