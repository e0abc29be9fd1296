// Enable the extra warnings and treat every warning as a failure
-Wextra
-Werror
--error-limit=0
