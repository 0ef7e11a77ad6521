expose w:slot_s3 w:slot_used_s3 w:full_s3 w:centre_s3 w:own_s3 w:rgbir_s3
delete -port o:out_*
