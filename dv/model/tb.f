// Packed against plain check of the reference model
tb_model.sv
tg_image.c
tg_ref.c
tg_model_check.c
