// Header agreement with the generated DPI prototypes
#include "Vtb__Dpi.h"
#include "../../model/sam_model.h"

// The two headers declare the same functions, so any type that differs stops the build here.
int sm_dpi_agreement = 1;
