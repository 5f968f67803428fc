wrc_sample_buffer_slots.v
wrc_sample_buffer.v
