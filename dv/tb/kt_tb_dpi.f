dv/model/kt_model.cpp
dv/model/kt_model_job.cpp
dv/model/kt_model_idft.cpp
dv/model/kt_model_precoder.cpp
dv/model/kt_model_dfts.cpp
dv/model/kt_model_dpi.cpp
