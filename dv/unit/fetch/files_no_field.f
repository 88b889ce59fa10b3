+define+TB_FETCH_FIELD=0
-f dv/unit/fetch/files.f
