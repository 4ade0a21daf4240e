+incdir+dv/model
dv/model/ak_model_agen.cpp
dv/model/ak_model_bit.cpp
dv/model/ak_model_calu.cpp
dv/model/ak_model_cfg.cpp
dv/model/ak_model_cmac.cpp
dv/model/ak_model_ctl.cpp
dv/model/ak_model_dfe.cpp
dv/model/ak_model_dma.cpp
dv/model/ak_model_dpi.cpp
dv/model/ak_model_regs.cpp
dv/model/ak_model_run.cpp
dv/model/ak_model_rvc.cpp
dv/model/ak_model_sys.cpp
dv/model/ak_model_task.cpp
dv/model/ak_model_vit.cpp
