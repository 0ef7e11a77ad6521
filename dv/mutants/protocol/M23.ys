blackbox da_fifo*
flatten
expose -evert c:u_words c:u_bursts
