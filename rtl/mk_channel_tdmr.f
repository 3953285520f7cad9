-f rtl/mk_channel_sr.f
