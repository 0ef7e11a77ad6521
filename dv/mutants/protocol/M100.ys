memory
blackbox da_merge_lane* da_elastic*
flatten
expose -evert c:g_lane[0].u_lane c:g_lane[1].u_lane c:u_buffer
