/* ============================================================================
 * model_acq_image.c : estimator at ratios where the preamble's image leaks
 * ============================================================================ */
#include "model_acq_case.h"

int main(void)
{
    static const acq_case_t cases[] = {
        {"image 0.53125 +0.4%", 0.53125, 0.004, 0, 0, 0.0, -1, -1, 0, 0, 10, -1, 1, 0, 0, 0, 0, 0.01},
        {"image 0.59375 -0.4%", 0.59375, -0.004, 0, 0, 0.0, -1, -1, 0, 0, 10, -1, 1, 0, 0, 0, 0, 0.01},
        {"image 0.96875 +0.4%", 0.96875, 0.004, 0, 0, 0.0, -1, -1, 0, 0, 10, -1, 1, 0, 0, 0, 0, 0.01},
    };
    size_t k;

    for (k = 0; k < sizeof cases / sizeof cases[0]; k++)
        run_case(&cases[k]);
    return test_finish("model_acq_image");
}
