/* ============================================================================
 * model_test.h : checks shared by the model self-tests
 * ============================================================================ */
#ifndef MODEL_TEST_H
#define MODEL_TEST_H

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static int test_errors;
static int test_checks;

#define CHECK(cond, ...)                                   \
    do {                                                   \
        test_checks++;                                     \
        if (!(cond)) {                                     \
            test_errors++;                                 \
            if (test_errors <= 20) {                       \
                printf("ERROR %s:%d: ", __FILE__, __LINE__); \
                printf(__VA_ARGS__);                       \
                printf("\n");                              \
            }                                              \
        }                                                  \
    } while (0)

/* Runs the independent Python reference on a dump; a failure to run fails. */
static inline void run_reference(const char *root, const char *args)
{
    char command[2048];
    int rc;

    snprintf(command, sizeof command, "python3 %s/dv/model/model_ref.py %s", root, args);
    fflush(stdout);
    rc = system(command);
    CHECK(rc == 0, "reference '%s' returned %d", args, rc);
}

static inline int test_finish(const char *name)
{
    printf("%s: %d checks, %d errors\n", name, test_checks, test_errors);
    if (test_errors == 0 && test_checks > 0) {
        printf("TEST PASSED\n");
        return 0;
    }
    printf("TEST FAILED\n");
    return 1;
}

#endif
