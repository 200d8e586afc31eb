+define+MERGE_REAL_LOOKUP
-f rtl/lookup/files.f
-f dv/unit/merge/tb.f
