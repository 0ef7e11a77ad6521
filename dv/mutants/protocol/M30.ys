blackbox da_line_store*
flatten
expose -evert c:u_line_store
