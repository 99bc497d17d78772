TESTS += aes_sbox
aes_sbox_FILES := dv/unit/aes/sbox.f
aes_sbox_TOP := lve_aes_sbox_tb
aes_sbox_SEEDS := 1

TESTS += aes_pipe
aes_pipe_FILES := dv/unit/aes/pipe.f
aes_pipe_TOP := lve_aes_pipe_tb
aes_pipe_SEEDS := 1 2 3
aes_pipe_DPI_SRCS := dv/unit/aes/lve_aes_ref.c
aes_pipe_DPI_LIBS := -lcrypto
